../../rtl/lntl_tab_pkg.sv
../../rtl/lntl_pkg.sv
-F ../sim/macros.f
../top/lntl_attn_tb.sv
