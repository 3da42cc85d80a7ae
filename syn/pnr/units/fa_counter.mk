# Place the 48 register file macros by script, in columns facing bands of cells
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/regfile_columns.tcl
export CORE_UTILIZATION    = 30

# Keep cells 6 um clear of the pin edges and out of the gaps between macros
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 2

# Keep M5 clear beside the pin edges, so no via lands on or beside a macro pin
export POST_PDN_TCL = $(LAYOUT_DIR)/regfile_pin_clearance.tcl
