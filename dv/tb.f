-F ../rtl/avc_vcu.f
+incdir+tb
tb/avc_tb_pkg.sv
tb/tb_top.sv
