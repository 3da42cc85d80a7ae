# Place the 40 register file macros by script, each with a pin channel of its own
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/fa_policer_macros.tcl

# Cut the rows out of the pin channels and the gaps between stacked macros
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 2
