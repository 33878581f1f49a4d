-F ../../../rtl/lntl_mac.f
-F ../../checkers/checkers.f
tb_mac.sv
