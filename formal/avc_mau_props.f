avc_mau_track.sv
avc_mau_props.sv
avc_mau_props_bind.sv
avc_mau_inv_access.sv
avc_mau_inv_access_props.sv
avc_mau_inv_access_bind.sv
avc_mau_inv_report.sv
avc_mau_inv_report_bind.sv
avc_mau_inv_limits.sv
avc_mau_inv_limits_props.sv
avc_mau_inv_limits_bind.sv
