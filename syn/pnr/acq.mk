# The two 2048x39 macros are 167 um tall, so the core is set by hand
# instead of from the utilization.
export DIE_AREA = 0 0 100 200
export CORE_AREA = 2 2 98 198
export CORE_UTILIZATION =
