# Size the die for the 21,998 port bits with pins on two layers each way, at the
# default pin spacing of two tracks. On M4 and M5 alone the die had to be 620 um
# wide, and the read returns crossed it with 85 ps of setup slack left at WC.
export DIE_AREA    = 0 0 315 315
export CORE_AREA   = 2 2 313 313
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
