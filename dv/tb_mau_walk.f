../rtl/avc_pkg.sv
../rtl/avc_mau_pkg.sv
../rtl/avc_clock_gate.sv
../rtl/avc_mau_walk.sv
../rtl/avc_mau_xlate.sv
+incdir+unit
unit/tb_mau_walk.sv
