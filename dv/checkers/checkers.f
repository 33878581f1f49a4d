lntl_ingress_chk.sv
lntl_csr_chk.sv
lntl_wmem_chk.sv
lntl_res_fifo_chk.sv
lntl_mac_chk.sv
lntl_smax_chk.sv
lntl_kvpage_chk.sv
lntl_seq_chk.sv
lntl_post_chk.sv
lntl_attn_cov.sv
