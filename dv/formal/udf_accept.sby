[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I . fa_pkg.sv fa_udf_extract.sv fv_udf_accept.sv --top fv_udf_accept
prep -top fv_udf_accept
async2sync
flatten
opt -full

[files]
../../rtl/fa_pkg.sv
../../rtl/fa_ecc_matrix.svh
../../rtl/fa_assert.svh
../../rtl/fa_udf_extract.sv
fv_udf_accept.sv
