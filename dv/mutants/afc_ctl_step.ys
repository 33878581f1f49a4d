# The AFC step unit, flattened to an AIGER file for ABC's dsec. Every register starts at zero in
# both copies, and x and undriven bits become zero.
read_slang -Wno-error=range-oob -Wno-error=index-oob rtl/lntl_afc_tab_pkg.sv rtl/lntl_afc_pkg.sv rtl/lntl_afc_ctl_step.sv --top lntl_afc_ctl_step
prep -flatten -top lntl_afc_ctl_step
memory_map
opt_clean
setundef -zero
setundef -zero -init
async2sync
techmap
opt -fast
dffunmap
aigmap
opt_clean
setundef -zero
write_aiger -zinit design.aig
