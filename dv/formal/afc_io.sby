[tasks]
prove
cover

[options]
timeout 600
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
prove: read_slang -DCHECK_LEMMAS -F afc_io_formal.f --top lntl_afc_io_formal
cover: read_slang -F afc_io_formal.f --top lntl_afc_io_formal
prep -top lntl_afc_io_formal
flatten
memory_collect
cutpoint u_io.u_fwd_fifo.slots
setundef -undriven -anyseq

[files]
afc_io_formal.f
../../rtl/lntl_afc_tab_pkg.sv
../../rtl/lntl_afc_pkg.sv
../../rtl/lntl_afc_reg_if.sv
../../rtl/lntl_afc_mic_if.sv
../../rtl/lntl_afc_probe_if.sv
../../rtl/lntl_afc_est_if.sv
../../rtl/lntl_afc_tick_if.sv
../../rtl/lntl_fifo.sv
../../rtl/lntl_afc_io.sv
lntl_afc_io_formal.sv
