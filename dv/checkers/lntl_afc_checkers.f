lntl_afc_io_chk.sv
lntl_afc_ctl_chk.sv
lntl_afc_probe_chk.sv
lntl_afc_hist_chk.sv
lntl_afc_lane_chk.sv
lntl_afc_coef_chk.sv
lntl_afc_mon_chk.sv
lntl_afc_csr_chk.sv
