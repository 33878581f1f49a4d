[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 24
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DFORMAL lntl_tab_pkg.sv lntl_pkg.sv lntl_kv_table.sv lntl_kvpage_formal.sv --top lntl_kvpage_formal
prep -top lntl_kvpage_formal

[files]
../../rtl/lntl_tab_pkg.sv
../../rtl/lntl_pkg.sv
../../rtl/lntl_kv_table.sv
lntl_kvpage_formal.sv
