# Size the die for the 6,409 port bits, at the default pin spacing of two tracks
export DIE_AREA  = 0 0 185 185
export CORE_AREA = 2 2 183 183
