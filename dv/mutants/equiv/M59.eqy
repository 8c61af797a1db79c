# M59: square_last_q resets to 1 instead of 0. It is read only together with
# square_live_q, which is low until the first power is ready, and that power
# writes square_last_q in the same clock. Both registers are left unmatched,
# so pdr proves their readers equal from the unknown start state, through
# reset. The same goes for the add input of the fourth-power sum, which is
# their AND with the square's done flag.
#
# The fault is in the estimator's own logic, and its multipliers, adders and
# log2 unit are the same files on both sides, so they are read as black boxes
# whose inputs must match. The sums are read in full, because a black box
# would make that AND a matched net.

[gold]
read_slang -F {gold}/rtl/common/common.f -F {gold}/rtl/tlm_common/tlm_common.f -F {gold}/rtl/track/track.f -F {gold}/rtl/frontend/frontend.f -F {gold}/rtl/tlm_demod/tlm_demod.f --blackboxed-module mbt_carry_save_mult --blackboxed-module mbt_carry_save_tree --blackboxed-module mbt_prefix_add --blackboxed-module mbt_scale_mult --blackboxed-module mbt_log2 --top mbt_tlm_esn0
prep -top mbt_tlm_esn0

[gate]
read_slang -F {gate}/rtl/common/common.f -F {gate}/rtl/tlm_common/tlm_common.f -F {gate}/rtl/track/track.f -F {gate}/rtl/frontend/frontend.f -F {gate}/rtl/tlm_demod/tlm_demod.f --blackboxed-module mbt_carry_save_mult --blackboxed-module mbt_carry_save_tree --blackboxed-module mbt_prefix_add --blackboxed-module mbt_scale_mult --blackboxed-module mbt_log2 --top mbt_tlm_esn0
prep -top mbt_tlm_esn0

[match mbt_tlm_esn0]
gold-nomatch square_last_q
gold-nomatch square_live_q
gold-nomatch u_sum4.add_i

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
