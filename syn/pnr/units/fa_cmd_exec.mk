# Size the die for the 13,716 port bits, at the default pin spacing of two tracks
export DIE_AREA  = 0 0 390 390
export CORE_AREA = 2 2 388 388
