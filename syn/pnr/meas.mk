# The lower add of the integrate-and-dump from set_i ended 4 ps short at WC
# when the repair aimed at zero, so the repair aims 30 ps past the clock here.
# The clock and the port budgets are unchanged.
export SETUP_SLACK_MARGIN = 30
