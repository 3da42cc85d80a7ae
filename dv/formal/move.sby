[tasks]
bmc
deep
cover
cover_full

[options]
bmc: mode bmc
bmc: depth 13
deep: mode bmc
deep: depth 54
deep: timeout 3600
cover: mode cover
cover: depth 24
cover_full: mode cover
cover_full: depth 54
cover_full: timeout 1800

[engines]
smtbmc yices

[script]
bmc: read_slang -DSYNTHESIS -DFV_MOVE_EAGER -I . fa_pkg.sv fa_bucket_summary.sv fa_place_move.sv fv_move.sv --top fv_move
deep: read_slang -DSYNTHESIS -DFV_MOVE_EAGER -I . fa_pkg.sv fa_bucket_summary.sv fa_place_move.sv fv_move.sv --top fv_move
cover: read_slang -DSYNTHESIS -I . fa_pkg.sv fa_bucket_summary.sv fa_place_move.sv fv_move.sv --top fv_move
cover_full: read_slang -DSYNTHESIS -DFV_MOVE_COVER_FULL -I . fa_pkg.sv fa_bucket_summary.sv fa_place_move.sv fv_move.sv --top fv_move
prep -top fv_move
flatten
setundef -undriven -anyseq
opt -full
opt_dff -sat
opt -full

[files]
../../rtl/fa_pkg.sv
../../rtl/fa_assert.svh
../../rtl/fa_bucket_summary.sv
../../rtl/fa_place_move.sv
fv_path.svh
fv_move.sv
