# M52: block_last_low_q resets to 1 instead of 0. It is read only together
# with high_valid_q, which is low until the first detector sample, and that
# sample writes block_last_low_q in the same clock. Both registers are left
# unmatched, so pdr proves their readers equal from the unknown start state,
# through reset.
#
# The fault is in the AGC's own logic, and its adders, multipliers, rounding
# and log2 unit are the same files on both sides, so they are read as black
# boxes whose inputs must match.

[gold]
read_slang -F {gold}/rtl/common/common.f -F {gold}/rtl/tlm_common/tlm_common.f -F {gold}/rtl/frontend/frontend.f -F {gold}/rtl/decim/decim.f -F {gold}/rtl/track/track.f -F {gold}/rtl/tlm_sync/tlm_sync.f --blackboxed-module mbt_carry_save_mult --blackboxed-module mbt_prefix_add --blackboxed-module mbt_round_sat --blackboxed-module mbt_carry_save_tree --blackboxed-module mbt_log2 --top mbt_tlm_agc
prep -top mbt_tlm_agc

[gate]
read_slang -F {gate}/rtl/common/common.f -F {gate}/rtl/tlm_common/tlm_common.f -F {gate}/rtl/frontend/frontend.f -F {gate}/rtl/decim/decim.f -F {gate}/rtl/track/track.f -F {gate}/rtl/tlm_sync/tlm_sync.f --blackboxed-module mbt_carry_save_mult --blackboxed-module mbt_prefix_add --blackboxed-module mbt_round_sat --blackboxed-module mbt_carry_save_tree --blackboxed-module mbt_log2 --top mbt_tlm_agc
prep -top mbt_tlm_agc

[match mbt_tlm_agc]
gold-nomatch block_last_low_q
gold-nomatch high_valid_q

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
