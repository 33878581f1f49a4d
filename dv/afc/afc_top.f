-F ../../rtl/lntl_afc.f
-F ../checkers/lntl_afc_checkers.f
