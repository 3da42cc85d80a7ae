# Parameters of the units laid out at a reduced size
#
# A unit past 40,000 cells after synthesis is laid out with smaller arrays. Each
# line gives the top parameters of one unit as NAME=VALUE words, used alike by
# synthesis for layout and by the equivalence check. make synth keeps the full
# size.

# Lookup front end with one partition, so two of the eight rule banks and 8 of
# the 32 slot decoders and compares. The arbiter, range checkers, chunk
# extraction, key builder and stage registers stay at full size, and the
# gather, hash, bank access, decode and compare of one partition are those of
# every partition. What shrinks is the fan-out of the S2 to S4 key registers,
# the operation and the write data, to a quarter, and the die, to 10 macros of
# 40. The full size is about three times past 40,000 cells. This size has about
# 41,000 after synthesis with the UDF extraction and compares, and it is the
# smallest that the bank count allows.
PNR_PARAMS_fa_lookup_front = Banks=2

# Four groups of four entries feed one candidate tree, as each of the four trees
# does at full size. Every entry has the full compare and write decode.
PNR_PARAMS_fa_tcam = NumEntries=16

# The counter is under 40,000 cells at full size, but its 192 macros would take
# a die four times as large. Here eight banks have two macro rows of three
# columns, where the full size has eight rows. The bank and row selects, the
# forwarding and both adder stages are the full size's logic.
PNR_PARAMS_fa_counter = NumPairs=2048

# One group of TCAM entries, one row of counter macros per bank and one row of
# policer macros. The units themselves are laid out at their own sizes, and this
# layout covers the stage registers, the delay line and the paths between units.
PNR_PARAMS_fa_lookup_back = TcamEntries=4 CounterPairs=1024 NumMeters=128
