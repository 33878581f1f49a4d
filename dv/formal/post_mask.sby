[tasks]
prove
cover

[options]
timeout 1200
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL lntl_tab_pkg.sv lntl_pkg.sv lntl_ctl_pkg.sv lntl_post_mask.sv lntl_post_mask_formal.sv --top lntl_post_mask_formal
prep -top lntl_post_mask_formal
flatten

[files]
../../rtl/lntl_tab_pkg.sv
../../rtl/lntl_pkg.sv
../../rtl/lntl_ctl_pkg.sv
../../rtl/lntl_post_mask.sv
lntl_post_mask_formal.sv
