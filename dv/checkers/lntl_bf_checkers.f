lntl_bf_io_chk.sv
lntl_bf_pass_chk.sv
lntl_bf_lane_chk.sv
lntl_bf_hist_chk.sv
lntl_bf_coef_chk.sv
lntl_bf_tx_chk.sv
lntl_bf_rx_chk.sv
lntl_bf_jbuf_chk.sv
lntl_bf_sync_chk.sv
lntl_bf_sync_loop_chk.sv
lntl_bf_agree_chk.sv
lntl_bf_csr_chk.sv
