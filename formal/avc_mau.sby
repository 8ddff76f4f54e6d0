[tasks]
safety: chk_safety bmc
progress: chk_progress bmc_long
cover: chk_cover cover

[options]
vcd off
bmc: mode bmc
bmc: depth 16
bmc_long: mode bmc
bmc_long: depth 40
cover: mode cover
cover: depth 12

[engines]
bmc: smtbmc bitwuzla
bmc_long: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
chk_safety: read_slang -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_formal.sv --top avc_mau_formal
chk_progress: read_slang -D PROGRESS -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_formal.sv --top avc_mau_formal
chk_cover: read_slang -D COVER -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_formal.sv --top avc_mau_formal
prep -flatten -top avc_mau_formal
formalff -declockgate
opt -full

[files]
../rtl
asap7_icg_model.sv
avc_mau_track.sv
avc_mau_formal.sv
