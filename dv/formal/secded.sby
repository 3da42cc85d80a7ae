[tasks]
slot_row0 slot row
slot_row1 slot row
slot_row2 slot row
slot_row3 slot row
slot_row4 slot row
slot_row5 slot row
slot_row6 slot row
slot_row7 slot row
slot_row8 slot row
slot_row9 slot row
slot_prove slot prove
slot_cover slot cover
action_row0 action row
action_row1 action row
action_row2 action row
action_row3 action row
action_row4 action row
action_row5 action row
action_row6 action row
action_prove action prove
action_cover action cover
link_row0 link row
link_row1 link row
link_row2 link row
link_row3 link row
link_row4 link row
link_row5 link row
link_row6 link row
link_prove link prove
link_cover link cover
dir_row0 dir row
dir_row1 dir row
dir_row2 dir row
dir_row3 dir row
dir_row4 dir row
dir_row5 dir row
dir_row6 dir row
dir_prove dir prove
dir_cover dir cover
packets_row0 packets row
packets_row1 packets row
packets_row2 packets row
packets_row3 packets row
packets_row4 packets row
packets_row5 packets row
packets_row6 packets row
packets_row7 packets row
packets_prove packets prove
packets_cover packets cover
bytes_row0 bytes row
bytes_row1 bytes row
bytes_row2 bytes row
bytes_row3 bytes row
bytes_row4 bytes row
bytes_row5 bytes row
bytes_row6 bytes row
bytes_row7 bytes row
bytes_prove bytes prove
bytes_cover bytes cover

[options]
row: mode bmc
row: depth 2
prove: mode bmc
prove: depth 2
cover: mode cover
cover: depth 2

[engines]
row: smtbmc bitwuzla
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
slot_row0: read_slang -DSYNTHESIS -I . -G DataW=302 -G CheckW=10 -G Row=0 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
slot_row1: read_slang -DSYNTHESIS -I . -G DataW=302 -G CheckW=10 -G Row=1 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
slot_row2: read_slang -DSYNTHESIS -I . -G DataW=302 -G CheckW=10 -G Row=2 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
slot_row3: read_slang -DSYNTHESIS -I . -G DataW=302 -G CheckW=10 -G Row=3 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
slot_row4: read_slang -DSYNTHESIS -I . -G DataW=302 -G CheckW=10 -G Row=4 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
slot_row5: read_slang -DSYNTHESIS -I . -G DataW=302 -G CheckW=10 -G Row=5 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
slot_row6: read_slang -DSYNTHESIS -I . -G DataW=302 -G CheckW=10 -G Row=6 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
slot_row7: read_slang -DSYNTHESIS -I . -G DataW=302 -G CheckW=10 -G Row=7 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
slot_row8: read_slang -DSYNTHESIS -I . -G DataW=302 -G CheckW=10 -G Row=8 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
slot_row9: read_slang -DSYNTHESIS -I . -G DataW=302 -G CheckW=10 -G Row=9 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
slot_prove: read_slang -DSYNTHESIS -I . -G DataW=302 -G CheckW=10 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
slot_cover: read_slang -DSYNTHESIS -I . -G DataW=302 -G CheckW=10 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
action_row0: read_slang -DSYNTHESIS -I . -G DataW=31 -G CheckW=7 -G Row=0 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
action_row1: read_slang -DSYNTHESIS -I . -G DataW=31 -G CheckW=7 -G Row=1 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
action_row2: read_slang -DSYNTHESIS -I . -G DataW=31 -G CheckW=7 -G Row=2 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
action_row3: read_slang -DSYNTHESIS -I . -G DataW=31 -G CheckW=7 -G Row=3 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
action_row4: read_slang -DSYNTHESIS -I . -G DataW=31 -G CheckW=7 -G Row=4 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
action_row5: read_slang -DSYNTHESIS -I . -G DataW=31 -G CheckW=7 -G Row=5 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
action_row6: read_slang -DSYNTHESIS -I . -G DataW=31 -G CheckW=7 -G Row=6 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
action_prove: read_slang -DSYNTHESIS -I . -G DataW=31 -G CheckW=7 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
action_cover: read_slang -DSYNTHESIS -I . -G DataW=31 -G CheckW=7 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
link_row0: read_slang -DSYNTHESIS -I . -G DataW=28 -G CheckW=7 -G Row=0 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
link_row1: read_slang -DSYNTHESIS -I . -G DataW=28 -G CheckW=7 -G Row=1 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
link_row2: read_slang -DSYNTHESIS -I . -G DataW=28 -G CheckW=7 -G Row=2 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
link_row3: read_slang -DSYNTHESIS -I . -G DataW=28 -G CheckW=7 -G Row=3 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
link_row4: read_slang -DSYNTHESIS -I . -G DataW=28 -G CheckW=7 -G Row=4 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
link_row5: read_slang -DSYNTHESIS -I . -G DataW=28 -G CheckW=7 -G Row=5 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
link_row6: read_slang -DSYNTHESIS -I . -G DataW=28 -G CheckW=7 -G Row=6 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
link_prove: read_slang -DSYNTHESIS -I . -G DataW=28 -G CheckW=7 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
link_cover: read_slang -DSYNTHESIS -I . -G DataW=28 -G CheckW=7 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
dir_row0: read_slang -DSYNTHESIS -I . -G DataW=39 -G CheckW=7 -G Row=0 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
dir_row1: read_slang -DSYNTHESIS -I . -G DataW=39 -G CheckW=7 -G Row=1 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
dir_row2: read_slang -DSYNTHESIS -I . -G DataW=39 -G CheckW=7 -G Row=2 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
dir_row3: read_slang -DSYNTHESIS -I . -G DataW=39 -G CheckW=7 -G Row=3 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
dir_row4: read_slang -DSYNTHESIS -I . -G DataW=39 -G CheckW=7 -G Row=4 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
dir_row5: read_slang -DSYNTHESIS -I . -G DataW=39 -G CheckW=7 -G Row=5 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
dir_row6: read_slang -DSYNTHESIS -I . -G DataW=39 -G CheckW=7 -G Row=6 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
dir_prove: read_slang -DSYNTHESIS -I . -G DataW=39 -G CheckW=7 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
dir_cover: read_slang -DSYNTHESIS -I . -G DataW=39 -G CheckW=7 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
packets_row0: read_slang -DSYNTHESIS -I . -G DataW=65 -G CheckW=8 -G Row=0 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
packets_row1: read_slang -DSYNTHESIS -I . -G DataW=65 -G CheckW=8 -G Row=1 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
packets_row2: read_slang -DSYNTHESIS -I . -G DataW=65 -G CheckW=8 -G Row=2 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
packets_row3: read_slang -DSYNTHESIS -I . -G DataW=65 -G CheckW=8 -G Row=3 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
packets_row4: read_slang -DSYNTHESIS -I . -G DataW=65 -G CheckW=8 -G Row=4 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
packets_row5: read_slang -DSYNTHESIS -I . -G DataW=65 -G CheckW=8 -G Row=5 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
packets_row6: read_slang -DSYNTHESIS -I . -G DataW=65 -G CheckW=8 -G Row=6 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
packets_row7: read_slang -DSYNTHESIS -I . -G DataW=65 -G CheckW=8 -G Row=7 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
packets_prove: read_slang -DSYNTHESIS -I . -G DataW=65 -G CheckW=8 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
packets_cover: read_slang -DSYNTHESIS -I . -G DataW=65 -G CheckW=8 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
bytes_row0: read_slang -DSYNTHESIS -I . -G DataW=66 -G CheckW=8 -G Row=0 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
bytes_row1: read_slang -DSYNTHESIS -I . -G DataW=66 -G CheckW=8 -G Row=1 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
bytes_row2: read_slang -DSYNTHESIS -I . -G DataW=66 -G CheckW=8 -G Row=2 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
bytes_row3: read_slang -DSYNTHESIS -I . -G DataW=66 -G CheckW=8 -G Row=3 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
bytes_row4: read_slang -DSYNTHESIS -I . -G DataW=66 -G CheckW=8 -G Row=4 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
bytes_row5: read_slang -DSYNTHESIS -I . -G DataW=66 -G CheckW=8 -G Row=5 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
bytes_row6: read_slang -DSYNTHESIS -I . -G DataW=66 -G CheckW=8 -G Row=6 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
bytes_row7: read_slang -DSYNTHESIS -I . -G DataW=66 -G CheckW=8 -G Row=7 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
bytes_prove: read_slang -DSYNTHESIS -I . -G DataW=66 -G CheckW=8 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
bytes_cover: read_slang -DSYNTHESIS -I . -G DataW=66 -G CheckW=8 fa_pkg.sv fa_secded_enc.sv fa_secded_dec.sv fv_secded.sv --top fv_secded
prep -top fv_secded
flatten
opt -full
prove: select -assert-count 1 w:u_dec.expected
prove: cutpoint w:u_dec.expected

[files]
../../rtl/fa_pkg.sv
../../rtl/fa_ecc_matrix.svh
../../rtl/fa_assert.svh
../../rtl/fa_secded_enc.sv
../../rtl/fa_secded_dec.sv
fv_secded.sv
