[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc boolector

[script]
read_slang -DSYNTHESIS -I . fa_pkg.sv fa_place_search.sv fv_search.sv --top fv_search
prep -top fv_search

[files]
../../rtl/fa_pkg.sv
../../rtl/fa_ecc_matrix.svh
../../rtl/fa_assert.svh
../../rtl/fa_place_search.sv
fv_path.svh
fv_search.sv
