-F ../rtl/avc_vcu.f
-F ../formal/avc_vcu_props.f
+incdir+tb
tb/avc_tb_pkg.sv
tb/tb_top.sv
