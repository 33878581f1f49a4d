[tasks]
square
sum
cover

[options]
timeout 600
square: mode prove
square: depth 4
sum: mode prove
sum: depth 15
cover: mode cover
cover: depth 30

[engines]
square: smtbmc bitwuzla
sum: smtbmc yices
cover: smtbmc yices

[script]
square: read_slang -F afc_pw_formal.f --top lntl_afc_pw_formal
sum: read_slang -DASSUME_SQUARE -DCHECK_SUM -F afc_pw_formal.f --top lntl_afc_pw_formal
cover: read_slang -DASSUME_SQUARE -F afc_pw_formal.f --top lntl_afc_pw_formal -G NumTaps=4
prep -top lntl_afc_pw_formal
flatten
memory_map
sum: cutpoint w:u_lane.square_q
cover: cutpoint w:u_lane.square_q
setundef -undriven -anyseq

[files]
afc_pw_formal.f
../../rtl/lntl_afc_tab_pkg.sv
../../rtl/lntl_afc_pkg.sv
../../rtl/lntl_afc_pass_if.sv
../../rtl/lntl_afc_est_if.sv
../../rtl/lntl_afc_hist_if.sv
../../rtl/lntl_afc_coef_if.sv
../../rtl/lntl_split_add.sv
../../rtl/lntl_afc_lane.sv
lntl_afc_pw_formal.sv
