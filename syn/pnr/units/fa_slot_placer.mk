# Size the die for the 12,371 port bits, at the default pin spacing of two tracks
export DIE_AREA  = 0 0 350 350
export CORE_AREA = 2 2 348 348
