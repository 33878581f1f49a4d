lntl_tab_pkg.sv
lntl_pkg.sv
lntl_slice_if.sv
lntl_wcmd_if.sv
lntl_abort_if.sv
lntl_event_if.sv
lntl_reg_if.sv
lntl_wctl_if.sv
lntl_secded_enc.sv
lntl_secded_dec.sv
lntl_ram_line.sv
lntl_fifo.sv
lntl_crc32.sv
lntl_wmem_loader.sv
lntl_wmem_stream.sv
lntl_wmem_scrub.sv
lntl_wmem.sv
