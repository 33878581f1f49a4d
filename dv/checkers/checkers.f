lntl_ingress_chk.sv
lntl_csr_chk.sv
lntl_wmem_chk.sv
