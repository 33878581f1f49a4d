# The AFC control unit with every reader of its sampled settings, in their flat-port wrapper,
# flattened to an AIGER file for ABC's dsec. Every register starts at zero in both copies, and x
# and undriven bits become zero.
read_slang -Wno-error=range-oob -Wno-error=index-oob rtl/lntl_afc_tab_pkg.sv rtl/lntl_afc_pkg.sv rtl/lntl_afc_reg_if.sv rtl/lntl_afc_cfg_if.sv rtl/lntl_afc_mic_if.sv rtl/lntl_afc_tick_if.sv rtl/lntl_afc_probe_if.sv rtl/lntl_afc_pass_if.sv rtl/lntl_afc_est_if.sv rtl/lntl_afc_hist_if.sv rtl/lntl_afc_coef_if.sv rtl/lntl_afc_win_if.sv rtl/lntl_afc_mon_if.sv rtl/lntl_ram_reg.sv rtl/lntl_split_add.sv rtl/lntl_afc_probe.sv rtl/lntl_afc_hist.sv rtl/lntl_afc_mon_power.sv rtl/lntl_afc_mon.sv rtl/lntl_afc_ctl_step.sv rtl/lntl_afc_ctl.sv dv/mutants/lntl_afc_cfg_flat.sv --top lntl_afc_cfg_flat
prep -flatten -top lntl_afc_cfg_flat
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
