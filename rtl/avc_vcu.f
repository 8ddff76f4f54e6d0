rtl/avc_pkg.sv
rtl/avc_clock_gate.sv
rtl/avc_intake.sv
rtl/avc_op_table.sv
rtl/avc_completion.sv
rtl/avc_xlate_track.sv
rtl/avc_write_grant.sv
rtl/avc_fault_horizon.sv
rtl/avc_flag_merge.sv
rtl/avc_retire.sv
rtl/avc_vcu.sv
