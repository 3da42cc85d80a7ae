[tasks]
bmc
deep
cover
cover_full

[options]
bmc: mode bmc
bmc: depth 12
deep: mode bmc
deep: depth 32
deep: timeout 1800
cover: mode cover
cover: depth 16
cover_full: mode cover
cover_full: depth 32
cover_full: timeout 900

[engines]
smtbmc yices

[script]
~cover_full: read_slang -DSYNTHESIS -DFV_SEARCH_STUB -I . fa_pkg.sv fa_bucket_summary.sv fv_search_stub.sv fa_place_move.sv fa_slot_placer.sv fv_placer.sv --top fv_placer
cover_full: read_slang -DSYNTHESIS -DFV_PLACER_COVER_FULL -DFV_SEARCH_STUB -I . fa_pkg.sv fa_bucket_summary.sv fv_search_stub.sv fa_place_move.sv fa_slot_placer.sv fv_placer.sv --top fv_placer
prep -top fv_placer
flatten
setundef -undriven -anyseq
opt -full
opt_dff -sat
opt -full

[files]
../../rtl/fa_pkg.sv
../../rtl/fa_ecc_matrix.svh
../../rtl/fa_assert.svh
../../rtl/fa_bucket_summary.sv
../../rtl/fa_slot_placer.sv
../../rtl/fa_place_move.sv
fv_search_stub.sv
fv_path.svh
fv_slot.svh
fv_placer.sv
