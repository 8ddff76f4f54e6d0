avc_pkg.sv
avc_mau_pkg.sv
avc_issue_pkg.sv
avc_clock_gate.sv
avc_issue_intake.sv
avc_issue_table.sv
avc_issue_board.sv
avc_issue_seq.sv
avc_issue_operand.sv
avc_issue.sv
