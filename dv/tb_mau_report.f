../rtl/avc_pkg.sv
../rtl/avc_mau_pkg.sv
../rtl/avc_clock_gate.sv
../rtl/avc_mau_access.sv
../rtl/avc_mau_report.sv
+incdir+unit
unit/tb_mau_report.sv
