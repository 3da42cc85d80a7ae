[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 72

[engines]
prove: smtbmc bitwuzla
cover: smtbmc boolector

[script]
read_slang -DSYNTHESIS -I . fa_pkg.sv fa_slot_arbiter.sv fa_result_fifo.sv fv_flow.sv --top fv_flow
prep -top fv_flow
memory_map
flatten
opt -full
opt_dff -sat
opt -full

[files]
../../rtl/fa_pkg.sv
../../rtl/fa_ecc_matrix.svh
../../rtl/fa_assert.svh
../../rtl/fa_slot_arbiter.sv
../../rtl/fa_result_fifo.sv
fv_flow.sv
