[tasks]
prove
cover

[options]
timeout 1200
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang lntl_tab_pkg.sv lntl_pkg.sv lntl_kv_table.sv lntl_kv_table_formal.sv --top lntl_kv_table_formal
prep -top lntl_kv_table_formal

[files]
../../rtl/lntl_tab_pkg.sv
../../rtl/lntl_pkg.sv
../../rtl/lntl_kv_table.sv
lntl_kv_table_formal.sv
