lntl_afc_gls_reset_tb.sv
