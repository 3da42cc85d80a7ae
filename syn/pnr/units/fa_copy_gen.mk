# Size the die for the 2,865 port bits, at the default pin spacing of two tracks
export DIE_AREA  = 0 0 85 85
export CORE_AREA = 2 2 83 83
