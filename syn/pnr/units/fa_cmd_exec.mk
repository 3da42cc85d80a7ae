# Size the die for the 24,268 port bits with pins on two layers each way, at the
# default pin spacing of two tracks. On M4 and M5 alone the die had to be 685 um
# wide, and the read valid that loads the held bucket images crossed it in 1.9 ns
# of buffers, missing setup at WC by 734 ps.
export DIE_AREA    = 0 0 345 345
export CORE_AREA   = 2 2 343 343
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Repair hold with 20 ps in hand. An input that goes straight to a register
# (cnt_rdata_i to the meter command's data) missed hold by 2.82 ps at WC after
# detailed routing without it.
export HOLD_SLACK_MARGIN = 20
