-F ../../../rtl/lntl_smax.f
tb_smax.sv
