# M45: epoch_q counts frequency writes down instead of up. Its only reader is
# the check clamp_fresh_a, whose operand the probe brings out as clamp_fresh_o,
# so the NCO is read with its assertion logic and compared at every output.

[gold]
read_slang --no-synthesis-define --ignore-assertions -I {gold}/rtl/common {gold}/rtl/common/mbt_pkg.sv {gold}/rtl/common/mbt_prefix_add.sv {gold}/rtl/frontend/mbt_nco.sv {equiv}/mbt_nco_epoch_probe.sv --top mbt_nco_epoch_probe
prep -top mbt_nco_epoch_probe

[gate]
read_slang --no-synthesis-define --ignore-assertions -I {gate}/rtl/common {gate}/rtl/common/mbt_pkg.sv {gate}/rtl/common/mbt_prefix_add.sv {gate}/rtl/frontend/mbt_nco.sv {equiv}/mbt_nco_epoch_probe.sv --top mbt_nco_epoch_probe
prep -top mbt_nco_epoch_probe

# The count and its history differ between the two and are compared only
# through the probe output, which pdr proves from the unknown start state.
[match mbt_nco_epoch_probe]
gold-nomatch u_nco.epoch_q
gold-nomatch epoch_past_q

# The bits of each net share one partition, to keep the number of runs down.
[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
