# Give the two flops of the synchronizer a die that the grid fits
export DIE_AREA  = 0 0 30 30
export CORE_AREA = 2 2 28 28
