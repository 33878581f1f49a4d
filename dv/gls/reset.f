-F ../sim/macros.f
lntl_gls_reset_tb.sv
