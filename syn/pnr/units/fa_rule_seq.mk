# Size the die for the 15,560 port bits, at the default pin spacing of two tracks
export DIE_AREA  = 0 0 440 440
export CORE_AREA = 2 2 438 438

# Repair hold with 20 ps in hand. The copy and TCAM words pass straight through
# from input to output port, and routing after the last repair took 2.66 ps
# more than the estimate on such a path at WC.
export HOLD_SLACK_MARGIN = 20
