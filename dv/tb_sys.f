-F ../rtl/avc_vcu.f
-F ../formal/avc_vcu_props.f
-F ../rtl/avc_mau.f
-F ../formal/avc_mau_props.f
-F ../rtl/avc_issue.f
+incdir+tb
+incdir+mau
+incdir+sys
mau/avc_mau_tb_pkg.sv
sys/avc_sys_pkg.sv
sys/tb_sys.sv
