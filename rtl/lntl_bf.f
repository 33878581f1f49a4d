lntl_bf_pkg.sv
lntl_bf_rs_pkg.sv
lntl_bf_tick_if.sv
lntl_bf_cfg_if.sv
lntl_bf_sync_if.sv
lntl_bf_rxproc_if.sv
lntl_bf_meas_if.sv
lntl_bf_stamp_if.sv
lntl_bf_adopt_if.sv
lntl_bf_agree_if.sv
lntl_bf_jbuf_if.sv
lntl_bf_txq_if.sv
lntl_bf_win_if.sv
lntl_bf_coef_host_if.sv
lntl_bf_event_if.sv
lntl_bf_lane_if.sv
lntl_bf_hist_if.sv
lntl_bf_coef_if.sv
lntl_fifo.sv
lntl_ram_reg.sv
lntl_split_add.sv
lntl_ram_256x32.sv
lntl_bf_crc32.sv
lntl_bf_io.sv
lntl_bf_pass_step.sv
lntl_bf_pass_out.sv
lntl_bf_pass.sv
lntl_bf_lane.sv
lntl_bf_hist.sv
lntl_bf_coef.sv
lntl_bf_tx.sv
lntl_bf_rx_commit.sv
lntl_bf_rx.sv
lntl_bf_jbuf.sv
lntl_bf_sync_tables.sv
lntl_bf_sync_loop.sv
lntl_bf_sync.sv
lntl_bf_agree.sv
lntl_bf_csr.sv
lntl_bf.sv
