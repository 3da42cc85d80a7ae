# Spread the 40 register file macros, which routed with 4,575 violations at 50%
export CORE_UTILIZATION = 30
