-F ../../../rtl/lntl_mac.f
tb_mac.sv
