# Parameters of the units laid out at a reduced size
#
# A unit past 40,000 cells after synthesis is laid out with smaller arrays. Each
# line gives the top parameters of one unit as NAME=VALUE words, used alike by
# synthesis for layout and by the equivalence check. make synth keeps the full
# size.

# Lookup front end with one partition, so two of the eight rule banks and 8 of
# the 32 slot compares. The arbiter, range checkers, key builder and stage
# registers stay at full size, and the gather, hash, bank access and compare of
# one partition are those of every partition. What shrinks is the fan-out of the
# S2 and S3 key registers, the operation and the write data, to a quarter, and
# the die, to 10 macros of 40.
PNR_PARAMS_fa_lookup_front = Banks=2
