# Place the 48 register file macros by script, in columns facing bands of cells
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/regfile_columns.tcl
export CORE_UTILIZATION    = 30

# Keep cells 6 um clear of the pin edges and out of the gaps between macros
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 2
