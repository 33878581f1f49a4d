lntl_tab_pkg.sv
lntl_pkg.sv
lntl_kv_if.sv
lntl_kvcmd_if.sv
lntl_kvwr_if.sv
lntl_abort_if.sv
lntl_event_if.sv
lntl_secded_enc.sv
lntl_secded_dec.sv
lntl_kv_table.sv
lntl_kv_pass.sv
lntl_kv_fill.sv
lntl_kv_repair.sv
lntl_kv_event.sv
lntl_kvpage.sv
lntl_ram_line_free.sv
lntl_kvpage_formal.sv
