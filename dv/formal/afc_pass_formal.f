lntl_afc_tab_pkg.sv
lntl_afc_pkg.sv
lntl_afc_reg_if.sv
lntl_afc_cfg_if.sv
lntl_afc_mic_if.sv
lntl_afc_tick_if.sv
lntl_afc_probe_if.sv
lntl_afc_pass_if.sv
lntl_afc_est_if.sv
lntl_afc_hist_if.sv
lntl_afc_coef_if.sv
lntl_afc_win_if.sv
lntl_afc_mon_if.sv
lntl_fifo.sv
lntl_ram_reg.sv
lntl_split_add.sv
lntl_afc_io.sv
lntl_afc_hist.sv
lntl_afc_coef.sv
lntl_afc_lane.sv
lntl_afc_ctl_step.sv
lntl_afc_ctl.sv
lntl_afc_pass_formal.sv
