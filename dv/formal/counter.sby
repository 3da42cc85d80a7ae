[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 14

[engines]
bmc: abc bmc3 -c
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -I . fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fa_counter.sv fv_ram_tracked.sv fv_counter_ref.sv fv_counter.sv --top fv_counter
prep -top fv_counter

[files]
../../rtl/fa_pkg.sv
../../rtl/fa_ecc_matrix.svh
../../rtl/fa_secded_enc.sv
../../rtl/fa_secded_dec.sv
../../rtl/fa_counter.sv
../../rtl/fa_assert.svh
fv_ram_tracked.sv
fv_counter_ref.sv
fv_counter.sv
