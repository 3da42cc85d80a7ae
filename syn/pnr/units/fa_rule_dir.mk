# Leave room between the eight directory and link macros
export CORE_UTILIZATION = 40
