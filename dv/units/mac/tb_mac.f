-F ../../../rtl/lntl_mac.f
../../checkers/lntl_res_fifo_chk.sv
../../checkers/lntl_mac_chk.sv
tb_mac.sv
