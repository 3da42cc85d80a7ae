# Size the die for the 7,829 port bits, at the default pin spacing of two tracks
export DIE_AREA  = 0 0 225 225
export CORE_AREA = 2 2 223 223
