# Router settings kept in the layout database

# Give port_clk the insertion delay of the tree at every step, so the ports
# are timed against neighbours clocked by a tree like this one. The flow's
# variable PNR_ALIGN_VIRTUAL_CLOCKS does not reach the stock scripts, which
# drop variables that a stage does not know.
align_virtual_clocks -follow
