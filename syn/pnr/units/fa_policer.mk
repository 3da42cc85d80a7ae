# Place the 40 register file macros by script, each with a pin channel of its own
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/fa_policer_macros.tcl

# Cut the rows out of the pin channels and the gaps between stacked macros
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 2

# Keep M5 clear beside the pin edges, as in the counter. A single obstruction on the
# first M5 track inside each pin edge routed clean at the default seed, but left 7
# end-of-line violations on the track just outside the pin edge at OR_SEED=7, where
# the router still dropped vias beside the pins of the bottom inner row.
export POST_PDN_TCL = $(LAYOUT_DIR)/regfile_pin_clearance.tcl
