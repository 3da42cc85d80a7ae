# Leave room on the die edge for the port bits of the update engine
export CORE_UTILIZATION = 30
