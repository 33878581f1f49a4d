-F ../afc/afc_top.f
../checkers/lntl_afc_cov.sv
afc_public.vlt
