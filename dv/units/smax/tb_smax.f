-F ../../../rtl/lntl_smax.f
-F ../../checkers/checkers.f
tb_smax.sv
