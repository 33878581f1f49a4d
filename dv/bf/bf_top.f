-F ../../rtl/lntl_bf.f
../sim/fakeram7_256x32.sv
-F ../checkers/lntl_bf_checkers.f
