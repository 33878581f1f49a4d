../../../rtl/lntl_bf_pkg.sv
../../../rtl/lntl_bf_rs_pkg.sv
../../../rtl/lntl_bf_tick_if.sv
../../../rtl/lntl_bf_coef_host_if.sv
../../../rtl/lntl_bf_lane_if.sv
../../../rtl/lntl_bf_hist_if.sv
../../../rtl/lntl_bf_coef_if.sv
../../../rtl/lntl_ram_reg.sv
../../../rtl/lntl_split_add.sv
../../sim/fakeram7_256x32.sv
../../../rtl/lntl_ram_256x32.sv
../../../rtl/lntl_bf_hist.sv
../../../rtl/lntl_bf_lane.sv
../../../rtl/lntl_bf_coef.sv
tb_bf_lane.sv
../../checkers/lntl_bf_lane_chk.sv
../../checkers/lntl_bf_hist_chk.sv
../../checkers/lntl_bf_coef_chk.sv
