[tasks]
bmc
deep
cover

[options]
bmc: mode bmc
bmc: depth 16
deep: mode bmc
deep: depth 32
deep: timeout 1800
cover: mode cover
cover: depth 32
cover: timeout 900

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFV_SEARCH_STUB -I . fa_pkg.sv fa_bucket_summary.sv fv_search_stub.sv fa_slot_placer.sv fv_placer.sv --top fv_placer
prep -top fv_placer
flatten
setundef -undriven -anyseq
opt -full
opt_dff -sat
opt -full

[files]
../../rtl/fa_pkg.sv
../../rtl/fa_assert.svh
../../rtl/fa_bucket_summary.sv
../../rtl/fa_slot_placer.sv
fv_search_stub.sv
fv_path.svh
fv_placer.sv
