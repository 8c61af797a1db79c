# M61: update_live_q resets to 1 instead of 0. It gates nco_cmd_o with the
# loop filter's write, which comes only from an update that a start began,
# and that start sets update_live_q in the same clock. The register, the gate
# it drives and the filter's busy flag, step count and command register (also
# named filter_cmd here) are left unmatched, so pdr proves the write equal
# from the unknown start state, through reset.
#
# The Costas detector, the FLL and the filter's multipliers, accumulators,
# comparators and adders are the same files on both sides, so they are read
# as black boxes whose inputs must match.

[gold]
read_slang -F {gold}/rtl/common/common.f -F {gold}/rtl/tlm_common/tlm_common.f -F {gold}/rtl/track/track.f -F {gold}/rtl/frontend/frontend.f -F {gold}/rtl/tlm_demod/tlm_demod.f --blackboxed-module mbt_tlm_costas --blackboxed-module mbt_tlm_fll --blackboxed-module mbt_prefix_add --blackboxed-module mbt_scale_mult --blackboxed-module mbt_wide_acc --blackboxed-module mbt_wide_cmp --top mbt_tlm_carrier
prep -top mbt_tlm_carrier

[gate]
read_slang -F {gate}/rtl/common/common.f -F {gate}/rtl/tlm_common/tlm_common.f -F {gate}/rtl/track/track.f -F {gate}/rtl/frontend/frontend.f -F {gate}/rtl/tlm_demod/tlm_demod.f --blackboxed-module mbt_tlm_costas --blackboxed-module mbt_tlm_fll --blackboxed-module mbt_prefix_add --blackboxed-module mbt_scale_mult --blackboxed-module mbt_wide_acc --blackboxed-module mbt_wide_cmp --top mbt_tlm_carrier
prep -top mbt_tlm_carrier

[match mbt_tlm_carrier]
gold-nomatch update_live_q
gold-nomatch write_allowed
gold-nomatch u_filter.busy_q
gold-nomatch u_filter.step_q
gold-nomatch u_filter.nco_cmd_o
gold-nomatch filter_cmd

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
