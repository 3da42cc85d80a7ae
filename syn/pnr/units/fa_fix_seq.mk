# Size the die for the 21,998 port bits, at the default pin spacing of two tracks
export DIE_AREA  = 0 0 620 620
export CORE_AREA = 2 2 618 618
