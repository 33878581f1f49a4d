-F ../../../rtl/lntl_kvpage.f
-F ../../sim/macros.f
tb_kvpage.sv
