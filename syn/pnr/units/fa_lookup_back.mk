# Place the 29 register file macros of the counter and policer by script, in
# columns facing bands of cells. Left to the macro placer they were turned every
# way with 2 um in front of some pin edges, and the layout routed with 2,826
# violations at the pins (3,664 with an 8 um halo, which the placer narrowed).
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/regfile_columns.tcl
export CORE_UTILIZATION    = 30

# Keep cells 6 um clear of the pin edges and out of the gaps between macros
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 2

# Keep M5 clear beside the pin edges, as in the counter's own layout. With the
# write masks driven from the row enables, the mask pins of a column share one
# net, and vias dropped among them left 21 end-of-line and spacing violations.
export POST_PDN_TCL = $(LAYOUT_DIR)/regfile_pin_clearance.tcl
