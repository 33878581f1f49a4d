lntl_tab_pkg.sv
lntl_pkg.sv
lntl_smax_pkg.sv
lntl_slice_if.sv
lntl_kv_if.sv
lntl_sum_if.sv
lntl_ovec_if.sv
lntl_kvwr_if.sv
lntl_frame_if.sv
lntl_maccmd_if.sv
lntl_wcmd_if.sv
lntl_kvcmd_if.sv
lntl_abort_if.sv
lntl_event_if.sv
lntl_reg_if.sv
lntl_wctl_if.sv
lntl_ctl_pkg.sv
lntl_post_if.sv
lntl_smax_ring_if.sv
lntl_secded_enc.sv
lntl_secded_dec.sv
lntl_ram_line.sv
lntl_ingress.sv
lntl_seq_prog.sv
lntl_seq.sv
lntl_res_fifo.sv
lntl_csa_tree.sv
lntl_split_add.sv
lntl_lns8_lin.sv
lntl_lns8_log.sv
lntl_mac.sv
lntl_smax_score.sv
lntl_smax_weight.sv
lntl_smax_sum.sv
lntl_smax_quotient.sv
lntl_smax.sv
lntl_post_norm.sv
lntl_post_mask.sv
lntl_post.sv
lntl_kv_table.sv
lntl_kv_pass.sv
lntl_kv_fill.sv
lntl_kv_repair.sv
lntl_kv_event.sv
lntl_kvpage.sv
lntl_fifo.sv
lntl_crc32.sv
lntl_wmem_loader.sv
lntl_wmem_stream.sv
lntl_wmem_scrub.sv
lntl_wmem.sv
lntl_csr_log.sv
lntl_csr.sv
lntl_attn.sv
