[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

# Right after elaboration the only undriven nets are the banks' read data, which becomes a free
# value in every cycle. The miter assumes it equal in both designs.
[script]
read_slang -Wno-error=range-oob -Wno-error=index-oob lntl_tab_pkg.sv lntl_pkg.sv lntl_ctl_pkg.sv lntl_slice_if.sv lntl_frame_if.sv lntl_post_if.sv lntl_maccmd_if.sv lntl_wcmd_if.sv lntl_kvcmd_if.sv lntl_wctl_if.sv lntl_reg_if.sv lntl_abort_if.sv lntl_event_if.sv lntl_seq_prog.sv lntl_seq.sv lntl_secded_enc.sv lntl_secded_dec.sv lntl_fifo.sv lntl_crc32.sv lntl_wmem_loader.sv lntl_wmem_stream.sv lntl_wmem_scrub.sv gold_lntl_wmem.sv lntl_wmem.sv lntl_ram_line_free.sv lntl_wmem_seq_side.sv lntl_wmem_seq_miter.sv --top lntl_wmem_seq_miter
prep -flatten -top lntl_wmem_seq_miter
setundef -undriven -anyseq
memory_map
opt_clean
setundef -zero -init

[files]
gate/rtl/lntl_tab_pkg.sv
gate/rtl/lntl_pkg.sv
gate/rtl/lntl_ctl_pkg.sv
gate/rtl/lntl_slice_if.sv
gate/rtl/lntl_frame_if.sv
gate/rtl/lntl_post_if.sv
gate/rtl/lntl_maccmd_if.sv
gate/rtl/lntl_wcmd_if.sv
gate/rtl/lntl_kvcmd_if.sv
gate/rtl/lntl_wctl_if.sv
gate/rtl/lntl_reg_if.sv
gate/rtl/lntl_abort_if.sv
gate/rtl/lntl_event_if.sv
gate/rtl/lntl_seq_prog.sv
gate/rtl/lntl_seq.sv
gate/rtl/lntl_secded_enc.sv
gate/rtl/lntl_secded_dec.sv
gate/rtl/lntl_fifo.sv
gate/rtl/lntl_crc32.sv
gate/rtl/lntl_wmem_loader.sv
gate/rtl/lntl_wmem_stream.sv
gate/rtl/lntl_wmem_scrub.sv
gold_lntl_wmem.sv gold/rtl/lntl_wmem.sv
gate/rtl/lntl_wmem.sv
gold/dv/mutants/lntl_ram_line_free.sv
gold/dv/mutants/lntl_wmem_seq_side.sv
gold/dv/mutants/lntl_wmem_seq_miter.sv
