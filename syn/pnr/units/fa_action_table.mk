# Make the core taller than the 166.6 um macro
export CORE_UTILIZATION  = 20
export CORE_ASPECT_RATIO = 2
