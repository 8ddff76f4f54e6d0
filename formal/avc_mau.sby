[tasks]
report_once: chk_report_once bmc_first
report_complete: chk_report_complete bmc
report_cutoff: chk_report_cutoff induct
access_limits: chk_access_limits bmc_short
access_order: chk_access_order prove_order
access_kill: chk_access_kill prove_kill
limit_pipeline: chk_limit_pipeline prove_pipeline
access_within: chk_access_within prove_within
progress: chk_progress bmc_long
cover: chk_cover cover
finish: chk_finish bmc_finish
finish_cover: chk_finish cover_finish

[options]
vcd off
bmc: mode bmc
bmc: depth 12
bmc_first: mode bmc
bmc_first: depth 9
bmc_short: mode bmc
bmc_short: depth 10
bmc_long: mode bmc
bmc_long: depth 16
prove_order: mode prove
prove_order: depth 3
prove_kill: mode prove
prove_kill: depth 3
induct: mode prove
induct: depth 3
prove_pipeline: mode prove
prove_pipeline: depth 3
prove_within: mode prove
prove_within: depth 3
cover: mode cover
cover: depth 10
bmc_finish: mode bmc
bmc_finish: depth 21
cover_finish: mode cover
cover_finish: depth 12

[engines]
bmc: smtbmc bitwuzla
bmc_first: smtbmc bitwuzla
bmc_short: smtbmc bitwuzla
bmc_long: smtbmc bitwuzla
prove_order: smtbmc bitwuzla
prove_kill: smtbmc bitwuzla
induct: smtbmc yices
prove_pipeline: smtbmc bitwuzla
prove_within: smtbmc bitwuzla
cover: smtbmc bitwuzla
bmc_finish: smtbmc bitwuzla
cover_finish: smtbmc bitwuzla

[script]
chk_report_once: read_slang -D CHECK_REPORT_ONCE -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_formal.sv --top avc_mau_formal
chk_report_complete: read_slang -D CHECK_REPORT_COMPLETE -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_formal.sv --top avc_mau_formal
chk_report_cutoff: read_slang -D CHECK_REPORT_CUTOFF -D REPORT_INVARIANTS -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_inv_report.sv avc_mau_formal.sv --top avc_mau_formal
chk_access_limits: read_slang -D CHECK_ACCESS_LIMITS -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_formal.sv --top avc_mau_formal
chk_access_order: read_slang -D CHECK_ACCESS_ORDER -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_inv_access.sv avc_mau_formal.sv --top avc_mau_formal
chk_access_kill: read_slang -D CHECK_ACCESS_KILL -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_inv_access.sv avc_mau_formal.sv --top avc_mau_formal
chk_limit_pipeline: read_slang -D CHECK_LIMIT_PIPELINE -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_inv_access.sv avc_mau_inv_limits.sv avc_mau_formal.sv --top avc_mau_formal
chk_access_within: read_slang -D CHECK_ACCESS_WITHIN -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_inv_access.sv avc_mau_inv_limits.sv avc_mau_formal.sv --top avc_mau_formal
chk_progress: read_slang -D PROGRESS -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_formal.sv --top avc_mau_formal
chk_cover: read_slang -D COVER -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_formal.sv --top avc_mau_formal
chk_finish: read_slang -D FINISH -D AVC_MAU_NUM_RECORDS=2 -D AVC_MAU_NUM_LOOKUPS=2 -D AVC_MAU_PIECE_DEPTH=4 --no-implicit-memories --unroll-limit=100000 -F rtl/avc_mau.f asap7_icg_model.sv avc_mau_track.sv avc_mau_formal.sv --top avc_mau_formal
prep -flatten -top avc_mau_formal
formalff -declockgate
opt -full

[files]
../rtl
asap7_icg_model.sv
avc_mau_track.sv
avc_mau_inv_access.sv
avc_mau_inv_report.sv
avc_mau_inv_limits.sv
avc_mau_formal.sv
