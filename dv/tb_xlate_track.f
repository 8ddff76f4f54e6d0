../rtl/avc_pkg.sv
../rtl/avc_clock_gate.sv
../rtl/avc_xlate_track.sv
+incdir+unit
unit/tb_xlate_track.sv
