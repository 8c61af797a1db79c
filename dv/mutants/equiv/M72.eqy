# M72: the generate loop of the three W1C flag checks runs no iteration, so
# the unit loses those checks and nothing else. The unit is read for
# synthesis, where the checks are empty, and the proof shows that the fault
# leaves every output and register as it was. The lost checks are not part
# of what it proves.
#
# The configuration sets are the same files on both sides, so they are read
# as a black box whose inputs must match.

[gold]
read_slang -F {gold}/rtl/common/common.f -F {gold}/rtl/tlm_common/tlm_common.f {gold}/rtl/ctrl/mbt_ctrl_tables_pkg.sv -F {gold}/rtl/tlm_ctrl/tlm_ctrl.f --blackboxed-module mbt_tlm_reg_config --top mbt_tlm_regs
prep -top mbt_tlm_regs

[gate]
read_slang -F {gate}/rtl/common/common.f -F {gate}/rtl/tlm_common/tlm_common.f {gate}/rtl/ctrl/mbt_ctrl_tables_pkg.sv -F {gate}/rtl/tlm_ctrl/tlm_ctrl.f --blackboxed-module mbt_tlm_reg_config --top mbt_tlm_regs
prep -top mbt_tlm_regs

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
