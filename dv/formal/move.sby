[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 54

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --single-unit --no-synthesis-define -I . fv_macros.svh fa_pkg.sv fa_bucket_summary.sv fa_place_move.sv fv_move.sv --top fv_move
prep -top fv_move
flatten
setundef -undriven -anyseq
setundef -init -zero
opt -full
opt_dff -sat
opt -full
opt_dff -sat
opt -full

[files]
../../rtl/fa_pkg.sv
../../rtl/fa_ecc_matrix.svh
../../rtl/fa_assert.svh
../../rtl/fa_bucket_summary.sv
../../rtl/fa_place_move.sv
fv_macros.svh
fv_path.svh
fv_slot.svh
fv_move.sv
