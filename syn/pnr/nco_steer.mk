# A small unit with wide command ports, so the die is sized for the pins and
# the hold buffers rather than for the logic
export CORE_UTILIZATION = 30
