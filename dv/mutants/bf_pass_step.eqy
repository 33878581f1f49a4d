# Both copies are read through the elaborator of synthesis. The slang front end types a
# part-select of a named signed type (sample_t) as signed, so it would sign-extend the widened
# operand, where the language, the simulator and synthesis extend it with zeros.
[gold]
!gate/tools/elab_flat.sh lntl_bf_pass_step bf_pass_step_gold.v gold/rtl/lntl_bf_pkg.sv gold/rtl/lntl_split_add.sv gold/rtl/lntl_bf_pass_step.sv
read_verilog bf_pass_step_gold.v
prep -flatten -top lntl_bf_pass_step
memory_map
opt
opt_clean
setundef -zero -init

[gate]
!gate/tools/elab_flat.sh lntl_bf_pass_step bf_pass_step_gate.v gate/rtl/lntl_bf_pkg.sv gate/rtl/lntl_split_add.sv gate/rtl/lntl_bf_pass_step.sv
read_verilog bf_pass_step_gate.v
prep -flatten -top lntl_bf_pass_step
memory_map
opt
opt_clean
setundef -zero -init

[strategy sat]
use sat
depth 3
