[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
cover: mode cover
cover: depth 45

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -F afc_pass_formal.f --top lntl_afc_pass_formal
prep -top lntl_afc_pass_formal
flatten
memory_map
cutpoint u_io.u_fwd_fifo.slots
setundef -undriven -anyseq

[files]
afc_pass_formal.f
../../rtl/lntl_afc_tab_pkg.sv
../../rtl/lntl_afc_pkg.sv
../../rtl/lntl_afc_reg_if.sv
../../rtl/lntl_afc_cfg_if.sv
../../rtl/lntl_afc_mic_if.sv
../../rtl/lntl_afc_tick_if.sv
../../rtl/lntl_afc_probe_if.sv
../../rtl/lntl_afc_pass_if.sv
../../rtl/lntl_afc_est_if.sv
../../rtl/lntl_afc_hist_if.sv
../../rtl/lntl_afc_coef_if.sv
../../rtl/lntl_afc_win_if.sv
../../rtl/lntl_afc_mon_if.sv
../../rtl/lntl_fifo.sv
../../rtl/lntl_ram_reg.sv
../../rtl/lntl_split_add.sv
../../rtl/lntl_afc_io.sv
../../rtl/lntl_afc_hist.sv
../../rtl/lntl_afc_coef.sv
../../rtl/lntl_afc_lane.sv
../../rtl/lntl_afc_ctl_step.sv
../../rtl/lntl_afc_ctl.sv
lntl_afc_pass_formal.sv
