avc_pkg.sv
avc_clock_gate.sv
avc_intake.sv
avc_op_table.sv
avc_squash.sv
avc_completion.sv
avc_xlate_track.sv
avc_write_grant.sv
avc_fault_horizon.sv
avc_flag_merge.sv
avc_retire.sv
avc_power_ctrl.sv
avc_irq_ctrl.sv
avc_vcu.sv
