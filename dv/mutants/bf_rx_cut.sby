[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

# Right after elaboration the only undriven nets are the jitter buffer banks' read data, which
# becomes a free value in every cycle. The miter assumes it equal in both designs.
[script]
read_slang -Wno-error=range-oob -Wno-error=index-oob lntl_bf_pkg.sv lntl_bf_tick_if.sv lntl_bf_cfg_if.sv lntl_bf_sync_if.sv lntl_bf_rxproc_if.sv lntl_bf_meas_if.sv lntl_bf_stamp_if.sv lntl_bf_adopt_if.sv lntl_bf_agree_if.sv lntl_bf_jbuf_if.sv lntl_bf_win_if.sv lntl_bf_coef_host_if.sv lntl_bf_event_if.sv lntl_ram_reg_free.sv lntl_bf_crc32.sv lntl_bf_rx_commit.sv gold_lntl_bf_rx.sv lntl_bf_rx.sv lntl_bf_jbuf.sv lntl_bf_sync_tables.sv lntl_bf_sync_loop.sv lntl_bf_sync.sv lntl_bf_agree.sv lntl_bf_csr.sv lntl_bf_rx_cut_flat.sv lntl_bf_rx_cut_miter.sv --top lntl_bf_rx_cut_miter
prep -flatten -top lntl_bf_rx_cut_miter
setundef -undriven -anyseq
memory_map
opt_clean
setundef -zero -init

[files]
gate/rtl/lntl_bf_pkg.sv
gate/rtl/lntl_bf_tick_if.sv
gate/rtl/lntl_bf_cfg_if.sv
gate/rtl/lntl_bf_sync_if.sv
gate/rtl/lntl_bf_rxproc_if.sv
gate/rtl/lntl_bf_meas_if.sv
gate/rtl/lntl_bf_stamp_if.sv
gate/rtl/lntl_bf_adopt_if.sv
gate/rtl/lntl_bf_agree_if.sv
gate/rtl/lntl_bf_jbuf_if.sv
gate/rtl/lntl_bf_win_if.sv
gate/rtl/lntl_bf_coef_host_if.sv
gate/rtl/lntl_bf_event_if.sv
gate/rtl/lntl_bf_crc32.sv
gate/rtl/lntl_bf_rx_commit.sv
gold_lntl_bf_rx.sv gold/rtl/lntl_bf_rx.sv
gate/rtl/lntl_bf_rx.sv
gate/rtl/lntl_bf_jbuf.sv
gate/rtl/lntl_bf_sync_tables.sv
gate/rtl/lntl_bf_sync_loop.sv
gate/rtl/lntl_bf_sync.sv
gate/rtl/lntl_bf_agree.sv
gate/rtl/lntl_bf_csr.sv
gold/dv/mutants/lntl_ram_reg_free.sv
gold/dv/mutants/lntl_bf_rx_cut_flat.sv
gold/dv/mutants/lntl_bf_rx_cut_miter.sv
