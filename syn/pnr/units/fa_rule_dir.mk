# Leave room between the twelve directory and link macros
export CORE_UTILIZATION = 40
