lntl_tab_pkg.sv
lntl_pkg.sv
lntl_smax_pkg.sv
lntl_sum_if.sv
lntl_kv_if.sv
lntl_ovec_if.sv
lntl_abort_if.sv
lntl_smax_ring_if.sv
lntl_res_fifo.sv
lntl_csa_tree.sv
lntl_split_add.sv
lntl_lns8_lin.sv
lntl_lns8_log.sv
lntl_smax_score.sv
lntl_smax_weight.sv
lntl_smax_sum.sv
lntl_smax_quotient.sv
lntl_smax.sv
