`verilator_config

// Package constants serve the testbench, the register header and units that
// read only some of them, so an unused one in a given build is expected.
lint_off -rule UNUSEDPARAM -file "*/avc_pkg.sv"

// The memory address unit's package holds constants for every one of its units
// and for the top's ports, so a unit linted on its own leaves some unread.
lint_off -rule UNUSEDPARAM -file "*/avc_mau_pkg.sv"
