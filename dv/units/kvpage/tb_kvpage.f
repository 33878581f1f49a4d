-F ../../../rtl/lntl_kvpage.f
-F ../../sim/macros.f
-F ../../checkers/checkers.f
tb_kvpage.sv
