-F bf_top.f
lntl_bf_pair_tb.sv
