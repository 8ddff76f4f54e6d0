avc_vcu_track.sv
avc_vcu_props.sv
avc_vcu_props_bind.sv
