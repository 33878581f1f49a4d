[gold]
read_slang -Wno-error=range-oob -Wno-error=index-oob gold/rtl/lntl_bf_pkg.sv gold/rtl/lntl_bf_rs_pkg.sv gold/rtl/lntl_bf_lane_if.sv gold/rtl/lntl_bf_hist_if.sv gold/rtl/lntl_bf_coef_if.sv gold/rtl/lntl_split_add.sv gold/rtl/lntl_bf_lane.sv gold/dv/mutants/lntl_bf_lane_flat.sv --top lntl_bf_lane_flat
prep -flatten -top lntl_bf_lane_flat
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob -Wno-error=index-oob gate/rtl/lntl_bf_pkg.sv gate/rtl/lntl_bf_rs_pkg.sv gate/rtl/lntl_bf_lane_if.sv gate/rtl/lntl_bf_hist_if.sv gate/rtl/lntl_bf_coef_if.sv gate/rtl/lntl_split_add.sv gate/rtl/lntl_bf_lane.sv gold/dv/mutants/lntl_bf_lane_flat.sv --top lntl_bf_lane_flat
prep -flatten -top lntl_bf_lane_flat
memory_map
opt_clean
setundef -zero -init

[strategy sat]
use sat
depth 3
