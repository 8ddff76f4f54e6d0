avc_pkg.sv
avc_mau_pkg.sv
avc_clock_gate.sv
avc_mau_intake.sv
avc_mau_records.sv
avc_mau_operand.sv
avc_mau_walk.sv
avc_mau_xlate.sv
avc_mau_report.sv
avc_mau_access.sv
avc_mau.sv
