# Place the 40 register file macros by script, each with a pin channel of its own
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/fa_policer_macros.tcl

# Cut the rows out of the pin channels and the gaps between stacked macros
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 2

# Keep the router's vias off the first M5 track inside the pin edges. Without this
# the layout routed with 55 violations, every one a via on that track at the pin edges
# of two macro columns, whose M4 patch met the macro's own supply straps.
export POST_PDN_TCL = $(LAYOUT_DIR)/regfile_pin_edges.tcl
