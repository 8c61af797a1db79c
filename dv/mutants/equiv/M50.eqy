# M50: the reset loop of the sample delay runs two entries past the end of
# sample_q. Those writes fall outside the array and are dropped, so both sides
# elaborate to the same registers.
#
# The fault is in the front end's own logic, and its submodules are the same
# files on both sides, so they are read as black boxes whose inputs must match.

[gold]
read_slang -F {gold}/rtl/common/common.f -F {gold}/rtl/tlm_common/tlm_common.f -F {gold}/rtl/frontend/frontend.f -F {gold}/rtl/decim/decim.f -F {gold}/rtl/tlm_front/tlm_front.f --blackboxed-module mbt_nco --blackboxed-module mbt_sincos --blackboxed-module mbt_mixer --blackboxed-module mbt_cic_integrator --blackboxed-module mbt_cic_comb --top mbt_tlm_frontend
prep -top mbt_tlm_frontend

[gate]
read_slang -F {gate}/rtl/common/common.f -F {gate}/rtl/tlm_common/tlm_common.f -F {gate}/rtl/frontend/frontend.f -F {gate}/rtl/decim/decim.f -F {gate}/rtl/tlm_front/tlm_front.f --blackboxed-module mbt_nco --blackboxed-module mbt_sincos --blackboxed-module mbt_mixer --blackboxed-module mbt_cic_integrator --blackboxed-module mbt_cic_comb --top mbt_tlm_frontend
prep -top mbt_tlm_frontend

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
