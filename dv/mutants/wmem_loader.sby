[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -Wno-error=range-oob -Wno-error=index-oob lntl_tab_pkg.sv lntl_pkg.sv lntl_crc32.sv gold_lntl_wmem_loader.sv lntl_wmem_loader.sv lntl_wmem_loader_miter.sv --top lntl_wmem_loader_miter
prep -flatten -top lntl_wmem_loader_miter
memory_map
opt_clean
setundef -zero -init

[files]
gate/rtl/lntl_tab_pkg.sv
gate/rtl/lntl_pkg.sv
gate/rtl/lntl_crc32.sv
gold_lntl_wmem_loader.sv gold/rtl/lntl_wmem_loader.sv
gate/rtl/lntl_wmem_loader.sv
gold/dv/mutants/lntl_wmem_loader_miter.sv
