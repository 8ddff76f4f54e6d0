-F ../rtl/avc_mau.f
+incdir+mau
mau/avc_mau_tb_pkg.sv
mau/tb_mau.sv
