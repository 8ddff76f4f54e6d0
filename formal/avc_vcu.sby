[tasks]
order: chk_order cut_release cut_clocks kind
drain: chk_drain cut_decide cut_retire cut_clocks pdr
release: chk_release cut_release cut_clocks kind
grant: chk_grant cut_release cut_clocks kind
flags: chk_flags cut_release cut_clocks kind
idle: chk_idle cut_clocks kind_deep
idle_bmc: chk_idle cut_clocks bmc
cover: chk_cover cut_clocks reach

[options]
vcd_sim on
pdr: mode prove
kind: mode prove
kind: depth 4
kind_deep: mode prove
kind_deep: depth 10
bmc: mode bmc
bmc: depth 16
reach: mode cover
reach: depth 20

[engines]
pdr: abc pdr
kind: smtbmc bitwuzla
kind_deep: smtbmc bitwuzla
bmc: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
chk_order: read_slang -D CHECK_ORDER -D LEMMA_ORDER -D LEMMA_IRQ --no-implicit-memories -F rtl/avc_vcu.f asap7_icg_model.sv avc_vcu_track.sv avc_vcu_formal.sv --top avc_vcu_formal
chk_drain: read_slang -D CHECK_DRAIN --no-implicit-memories -F rtl/avc_vcu.f asap7_icg_model.sv avc_vcu_track.sv avc_vcu_formal.sv --top avc_vcu_formal
chk_release: read_slang -D CHECK_RELEASE -D LEMMA_ORDER -D LEMMA_IRQ -D LEMMA_XLATE -D LEMMA_FAULT -D ASSUME_LSU --no-implicit-memories -F rtl/avc_vcu.f asap7_icg_model.sv avc_vcu_track.sv avc_vcu_formal.sv --top avc_vcu_formal
chk_grant: read_slang -D CHECK_GRANT -D LEMMA_ORDER -D LEMMA_IRQ -D LEMMA_XLATE -D LEMMA_RESOLVE --no-implicit-memories -F rtl/avc_vcu.f asap7_icg_model.sv avc_vcu_track.sv avc_vcu_formal.sv --top avc_vcu_formal
chk_flags: read_slang -D CHECK_FLAGS -D LEMMA_ORDER -D LEMMA_IRQ -D LEMMA_XLATE -D LEMMA_FLAGS -D ASSUME_FU --no-implicit-memories -F rtl/avc_vcu.f asap7_icg_model.sv avc_vcu_track.sv avc_vcu_formal.sv --top avc_vcu_formal
chk_cover: read_slang -D COVER -D ASSUME_LSU -D ASSUME_FU --no-implicit-memories -F rtl/avc_vcu.f asap7_icg_model.sv avc_vcu_track.sv avc_vcu_formal.sv --top avc_vcu_formal
chk_idle: read_slang -D CHECK_IDLE -G ASSUME_LEMMAS=1 -D LEMMA_ORDER -D LEMMA_IRQ -D LEMMA_XLATE -D LEMMA_FAULT -D LEMMA_RESOLVE -D LEMMA_FLAGS -D ASSUME_LSU -D ASSUME_FU --no-implicit-memories -F rtl/avc_vcu.f asap7_icg_model.sv avc_vcu_track.sv avc_vcu_formal.sv --top avc_vcu_formal
prep -flatten -top avc_vcu_formal
formalff -declockgate
cut_clocks: cutpoint w:dut.fu_running w:dut.lane_running
cut_decide: cutpoint w:dut.decided w:dut.decide_valid w:dut.decide_tag
cut_retire: cutpoint w:dut.answered w:dut.finished w:dut.release_done
cut_release: cutpoint w:dut.release_done
opt -full

[files]
../rtl
asap7_icg_model.sv
avc_vcu_track.sv
avc_vcu_formal.sv
