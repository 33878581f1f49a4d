../../../rtl/lntl_bf_pkg.sv
../../../rtl/lntl_bf_jbuf_if.sv
../../../rtl/lntl_ram_reg.sv
../../../rtl/lntl_bf_jbuf.sv
../../checkers/lntl_bf_jbuf_chk.sv
tb_bf_jbuf.sv
