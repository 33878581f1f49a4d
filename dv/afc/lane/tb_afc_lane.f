../../../rtl/lntl_afc_pkg.sv
../../../rtl/lntl_afc_tab_pkg.sv
../../../rtl/lntl_afc_pass_if.sv
../../../rtl/lntl_afc_hist_if.sv
../../../rtl/lntl_afc_coef_if.sv
../../../rtl/lntl_afc_est_if.sv
../../../rtl/lntl_afc_tick_if.sv
../../../rtl/lntl_afc_cfg_if.sv
../../../rtl/lntl_ram_reg.sv
../../../rtl/lntl_split_add.sv
../../../rtl/lntl_afc_hist.sv
../../../rtl/lntl_afc_lane.sv
../../../rtl/lntl_afc_coef.sv
../../checkers/lntl_afc_hist_chk.sv
../../checkers/lntl_afc_lane_chk.sv
../../checkers/lntl_afc_coef_chk.sv
tb_afc_lane.sv
