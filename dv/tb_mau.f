-F ../rtl/avc_mau.f
-F ../formal/avc_mau_props.f
+incdir+mau
mau/avc_mau_tb_pkg.sv
mau/tb_mau.sv
