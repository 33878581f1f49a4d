[gold]
read_slang -Wno-error=range-oob -Wno-error=index-oob gold/rtl/lntl_tab_pkg.sv gold/rtl/lntl_pkg.sv gold/rtl/lntl_event_if.sv gold/rtl/lntl_kv_event.sv gold/dv/mutants/lntl_kv_event_flat.sv --top lntl_kv_event_flat
prep -flatten -top lntl_kv_event_flat
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob -Wno-error=index-oob gate/rtl/lntl_tab_pkg.sv gate/rtl/lntl_pkg.sv gate/rtl/lntl_event_if.sv gate/rtl/lntl_kv_event.sv gold/dv/mutants/lntl_kv_event_flat.sv --top lntl_kv_event_flat
prep -flatten -top lntl_kv_event_flat
memory_map
opt_clean
setundef -zero -init

[match *]
gold-nomatch u_event.emit_word
gate-nomatch u_event.emit_word
gold-nomatch u_event.emit_bit
gate-nomatch u_event.emit_bit

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
pin *
