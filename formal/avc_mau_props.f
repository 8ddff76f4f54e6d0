avc_mau_track.sv
avc_mau_props.sv
avc_mau_props_bind.sv
