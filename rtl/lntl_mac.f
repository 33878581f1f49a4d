lntl_tab_pkg.sv
lntl_pkg.sv
lntl_maccmd_if.sv
lntl_slice_if.sv
lntl_kv_if.sv
lntl_sum_if.sv
lntl_abort_if.sv
lntl_res_fifo.sv
lntl_csa_tree.sv
lntl_split_add.sv
lntl_lns8_lin.sv
lntl_lns8_log.sv
lntl_mac.sv
