-F ../../rtl/lntl_attn.f
-F ../sim/macros.f
-F ../checkers/checkers.f
lntl_attn_tb.sv
