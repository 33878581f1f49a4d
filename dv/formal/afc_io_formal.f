lntl_afc_tab_pkg.sv
lntl_afc_pkg.sv
lntl_afc_reg_if.sv
lntl_afc_mic_if.sv
lntl_afc_probe_if.sv
lntl_afc_est_if.sv
lntl_afc_tick_if.sv
lntl_fifo.sv
lntl_afc_io.sv
lntl_afc_io_formal.sv
