# Written by formal/adder_sizes.py --write from the elaborated design.
# Each task proves one size that the design uses. A tree task assumes
# the step statements that the step task of its width proves.

[tasks]
add_w14
add_w15
add_w16
add_w17
add_w18
add_w19
add_w20
add_w21
add_w23
add_w24
add_w25
add_w27
add_w43
step_w17
step_w20
step_w27
step_w36
step_w41
step_w42
step_w43
step_w48
tree_r2_w48
tree_r6_w48
tree_r7_w43
tree_r8_w17
tree_r8_w48
tree_r10_w20
tree_r10_w27
tree_r10_w42
tree_r12_w48
tree_r15_w36
tree_r17_w41
tree_r18_w48

[options]
mode bmc
depth 1

[engines]
smtbmc yices

[script]
add_w14: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=14
add_w14: prep -top mbt_prefix_add_props
add_w15: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=15
add_w15: prep -top mbt_prefix_add_props
add_w16: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=16
add_w16: prep -top mbt_prefix_add_props
add_w17: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=17
add_w17: prep -top mbt_prefix_add_props
add_w18: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=18
add_w18: prep -top mbt_prefix_add_props
add_w19: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=19
add_w19: prep -top mbt_prefix_add_props
add_w20: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=20
add_w20: prep -top mbt_prefix_add_props
add_w21: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=21
add_w21: prep -top mbt_prefix_add_props
add_w23: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=23
add_w23: prep -top mbt_prefix_add_props
add_w24: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=24
add_w24: prep -top mbt_prefix_add_props
add_w25: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=25
add_w25: prep -top mbt_prefix_add_props
add_w27: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=27
add_w27: prep -top mbt_prefix_add_props
add_w43: read_slang mbt_prefix_add.sv mbt_adder_props.sv --top mbt_prefix_add_props -G WIDTH=43
add_w43: prep -top mbt_prefix_add_props
step_w17: read_slang mbt_adder_props.sv --top mbt_carry_save_step_props -G WIDTH=17
step_w17: prep -top mbt_carry_save_step_props
step_w20: read_slang mbt_adder_props.sv --top mbt_carry_save_step_props -G WIDTH=20
step_w20: prep -top mbt_carry_save_step_props
step_w27: read_slang mbt_adder_props.sv --top mbt_carry_save_step_props -G WIDTH=27
step_w27: prep -top mbt_carry_save_step_props
step_w36: read_slang mbt_adder_props.sv --top mbt_carry_save_step_props -G WIDTH=36
step_w36: prep -top mbt_carry_save_step_props
step_w41: read_slang mbt_adder_props.sv --top mbt_carry_save_step_props -G WIDTH=41
step_w41: prep -top mbt_carry_save_step_props
step_w42: read_slang mbt_adder_props.sv --top mbt_carry_save_step_props -G WIDTH=42
step_w42: prep -top mbt_carry_save_step_props
step_w43: read_slang mbt_adder_props.sv --top mbt_carry_save_step_props -G WIDTH=43
step_w43: prep -top mbt_carry_save_step_props
step_w48: read_slang mbt_adder_props.sv --top mbt_carry_save_step_props -G WIDTH=48
step_w48: prep -top mbt_carry_save_step_props
tree_r2_w48: read_slang mbt_carry_save_tree.sv mbt_adder_props.sv --top mbt_carry_save_tree_props -G ROWS=2 -G WIDTH=48
tree_r2_w48: prep -top mbt_carry_save_tree_props
tree_r6_w48: read_slang mbt_carry_save_tree.sv mbt_adder_props.sv --top mbt_carry_save_tree_props -G ROWS=6 -G WIDTH=48
tree_r6_w48: prep -top mbt_carry_save_tree_props
tree_r7_w43: read_slang mbt_carry_save_tree.sv mbt_adder_props.sv --top mbt_carry_save_tree_props -G ROWS=7 -G WIDTH=43
tree_r7_w43: prep -top mbt_carry_save_tree_props
tree_r8_w17: read_slang mbt_carry_save_tree.sv mbt_adder_props.sv --top mbt_carry_save_tree_props -G ROWS=8 -G WIDTH=17
tree_r8_w17: prep -top mbt_carry_save_tree_props
tree_r8_w48: read_slang mbt_carry_save_tree.sv mbt_adder_props.sv --top mbt_carry_save_tree_props -G ROWS=8 -G WIDTH=48
tree_r8_w48: prep -top mbt_carry_save_tree_props
tree_r10_w20: read_slang mbt_carry_save_tree.sv mbt_adder_props.sv --top mbt_carry_save_tree_props -G ROWS=10 -G WIDTH=20
tree_r10_w20: prep -top mbt_carry_save_tree_props
tree_r10_w27: read_slang mbt_carry_save_tree.sv mbt_adder_props.sv --top mbt_carry_save_tree_props -G ROWS=10 -G WIDTH=27
tree_r10_w27: prep -top mbt_carry_save_tree_props
tree_r10_w42: read_slang mbt_carry_save_tree.sv mbt_adder_props.sv --top mbt_carry_save_tree_props -G ROWS=10 -G WIDTH=42
tree_r10_w42: prep -top mbt_carry_save_tree_props
tree_r12_w48: read_slang mbt_carry_save_tree.sv mbt_adder_props.sv --top mbt_carry_save_tree_props -G ROWS=12 -G WIDTH=48
tree_r12_w48: prep -top mbt_carry_save_tree_props
tree_r15_w36: read_slang mbt_carry_save_tree.sv mbt_adder_props.sv --top mbt_carry_save_tree_props -G ROWS=15 -G WIDTH=36
tree_r15_w36: prep -top mbt_carry_save_tree_props
tree_r17_w41: read_slang mbt_carry_save_tree.sv mbt_adder_props.sv --top mbt_carry_save_tree_props -G ROWS=17 -G WIDTH=41
tree_r17_w41: prep -top mbt_carry_save_tree_props
tree_r18_w48: read_slang mbt_carry_save_tree.sv mbt_adder_props.sv --top mbt_carry_save_tree_props -G ROWS=18 -G WIDTH=48
tree_r18_w48: prep -top mbt_carry_save_tree_props

[files]
rtl/common/mbt_assert.svh
rtl/common/mbt_prefix_add.sv
rtl/common/mbt_carry_save_tree.sv
formal/mbt_adder_props.sv
