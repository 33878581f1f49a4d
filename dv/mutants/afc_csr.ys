# The AFC register block in its flat-port wrapper, flattened to an AIGER file for ABC's dsec.
# Every register starts at zero in both copies, and x and undriven bits become zero.
read_slang -Wno-error=range-oob -Wno-error=index-oob rtl/lntl_afc_pkg.sv rtl/lntl_afc_reg_if.sv rtl/lntl_afc_win_if.sv rtl/lntl_afc_tick_if.sv rtl/lntl_afc_est_if.sv rtl/lntl_afc_mon_if.sv rtl/lntl_afc_csr.sv dv/mutants/lntl_afc_csr_flat.sv --top lntl_afc_csr_flat
prep -flatten -top lntl_afc_csr_flat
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
