[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -Wno-error=range-oob -Wno-error=index-oob lntl_bf_pkg.sv lntl_bf_tick_if.sv lntl_bf_cfg_if.sv lntl_bf_sync_if.sv lntl_bf_rxproc_if.sv lntl_bf_meas_if.sv lntl_bf_adopt_if.sv lntl_bf_jbuf_if.sv lntl_bf_event_if.sv lntl_bf_crc32.sv lntl_bf_rx_commit.sv gold_lntl_bf_rx.sv lntl_bf_rx.sv lntl_bf_rx_flat.sv lntl_bf_rx_miter.sv --top lntl_bf_rx_miter
prep -flatten -top lntl_bf_rx_miter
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
gate/rtl/lntl_bf_adopt_if.sv
gate/rtl/lntl_bf_jbuf_if.sv
gate/rtl/lntl_bf_event_if.sv
gate/rtl/lntl_bf_crc32.sv
gate/rtl/lntl_bf_rx_commit.sv
gold_lntl_bf_rx.sv gold/rtl/lntl_bf_rx.sv
gate/rtl/lntl_bf_rx.sv
gold/dv/mutants/lntl_bf_rx_flat.sv
gold/dv/mutants/lntl_bf_rx_miter.sv
