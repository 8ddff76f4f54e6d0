`verilator_config

// Package constants serve the testbench, the register header and units that
// read only some of them, so an unused one in a given build is expected.
lint_off -rule UNUSEDPARAM -file "*/avc_pkg.sv"

// The memory address unit's package serves every unit of the block and the register header,
// so a unit that reads only some of its constants is expected.
lint_off -rule UNUSEDPARAM -file "*/avc_mau_pkg.sv"

// The issue package serves every unit of the block, and its step functions take the whole
// entry shape or notice and read only the fields that they need.
lint_off -rule UNUSEDPARAM -file "*/avc_issue_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*/avc_issue_pkg.sv"
