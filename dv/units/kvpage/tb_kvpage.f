-F ../../../rtl/lntl_kvpage.f
-F ../../sim/macros.f
../../checkers/lntl_kvpage_chk.sv
tb_kvpage.sv
