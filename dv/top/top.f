-F ../../rtl/lntl_attn.f
-F ../sim/macros.f
-F ../checkers/checkers.f
