lntl_afc_tab_pkg.sv
lntl_afc_pkg.sv
lntl_afc_pass_if.sv
lntl_afc_est_if.sv
lntl_afc_hist_if.sv
lntl_afc_coef_if.sv
lntl_split_add.sv
lntl_afc_lane.sv
lntl_afc_pw_formal.sv
