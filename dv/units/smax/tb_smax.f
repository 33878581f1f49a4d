-F ../../../rtl/lntl_smax.f
../../checkers/lntl_res_fifo_chk.sv
../../checkers/lntl_smax_chk.sv
tb_smax.sv
