# M40: pending_q resets to 1 instead of 0. It is read by rd_req_o together
# with count_q, so both registers are left unmatched and pdr proves the
# outputs equal from the unknown start state, through reset.
#
# The unit is read for synthesis, without the RTL's own checks. One of them,
# read_is_granted_a, also reads pending_q: in the first clock after reset it
# fails in the original and passes in the copy if rd_valid_i is already high.
# The record FIFO never drives it so, because its rd_valid_q resets low and no
# read can be granted in reset.

[gold]
read_slang -I {gold}/rtl/common {gold}/rtl/output/mbt_axis_tx.sv --top mbt_axis_tx
prep -top mbt_axis_tx

[gate]
read_slang -I {gate}/rtl/common {gate}/rtl/output/mbt_axis_tx.sv --top mbt_axis_tx
prep -top mbt_axis_tx

[match mbt_axis_tx]
gold-nomatch pending_q
gold-nomatch count_q

[strategy pdr]
use sby
engine abc pdr
