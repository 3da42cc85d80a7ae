# Size the die for the 15,560 port bits, at the default pin spacing of two tracks
export DIE_AREA  = 0 0 440 440
export CORE_AREA = 2 2 438 438
