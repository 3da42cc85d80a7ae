# Size the die for the 1,335 port bits, at the default pin spacing of two tracks
export DIE_AREA  = 0 0 45 45
export CORE_AREA = 2 2 43 43
