[gold]
read_slang gold/rtl/lntl_tab_pkg.sv gold/rtl/lntl_pkg.sv gold/rtl/lntl_event_if.sv gold/rtl/lntl_kv_event.sv gold/dv/mutants/lntl_kv_event_flat.sv --top lntl_kv_event_flat
prep -flatten -top lntl_kv_event_flat
memory_map
opt_clean

[gate]
read_slang gate/rtl/lntl_tab_pkg.sv gate/rtl/lntl_pkg.sv gate/rtl/lntl_event_if.sv gate/rtl/lntl_kv_event.sv gold/dv/mutants/lntl_kv_event_flat.sv --top lntl_kv_event_flat
prep -flatten -top lntl_kv_event_flat
memory_map
opt_clean

[match *]
gold-nomatch u_event.emit_word
gate-nomatch u_event.emit_word
gold-nomatch u_event.emit_bit
gate-nomatch u_event.emit_bit

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
