# Size the die for the 15,560 port bits, at the default pin spacing of two tracks
export DIE_AREA  = 0 0 440 440
export CORE_AREA = 2 2 438 438

# Repair hold with 20 ps in hand. The copy word passes straight from copy_i to
# place_req_copy_o, and with no margin such a path missed hold by 2.66 ps at WC
# after detailed routing, which comes after the last repair.
export HOLD_SLACK_MARGIN = 20
