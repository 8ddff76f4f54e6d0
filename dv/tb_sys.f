-F ../rtl/avc_vcu.f
-F ../formal/avc_vcu_props.f
../rtl/avc_mau_pkg.sv
../rtl/avc_mau_intake.sv
../rtl/avc_mau_records.sv
../rtl/avc_mau_operand.sv
../rtl/avc_mau_walk.sv
../rtl/avc_mau_xlate.sv
../rtl/avc_mau_report.sv
../rtl/avc_mau_access.sv
../rtl/avc_mau.sv
+incdir+tb
+incdir+mau
+incdir+sys
mau/avc_mau_tb_pkg.sv
sys/avc_sys_pkg.sv
sys/tb_sys.sv
