[gold]
read_slang -Wno-error=range-oob -Wno-error=index-oob gold/rtl/lntl_tab_pkg.sv gold/rtl/lntl_pkg.sv gold/rtl/lntl_kv_if.sv gold/rtl/lntl_kv_pass.sv gold/dv/mutants/lntl_kv_pass_flat.sv --top lntl_kv_pass_flat
prep -flatten -top lntl_kv_pass_flat
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob -Wno-error=index-oob gate/rtl/lntl_tab_pkg.sv gate/rtl/lntl_pkg.sv gate/rtl/lntl_kv_if.sv gate/rtl/lntl_kv_pass.sv gold/dv/mutants/lntl_kv_pass_flat.sv --top lntl_kv_pass_flat
prep -flatten -top lntl_kv_pass_flat
memory_map
opt_clean
setundef -zero -init

[match *]
gold-nomatch g_pass*.u_pass.loaded_q
gate-nomatch g_pass*.u_pass.loaded_q
gold-nomatch g_pass*.u_pass.lines
gate-nomatch g_pass*.u_pass.lines
gold-nomatch g_pass*.u_pass.line_pick
gate-nomatch g_pass*.u_pass.line_pick
gold-nomatch g_pass*.u_pass.lines_after
gate-nomatch g_pass*.u_pass.lines_after
gold-nomatch g_pass*.read_line
gate-nomatch g_pass*.read_line
gold-nomatch g_pass*.u_pass.read_line_o
gate-nomatch g_pass*.u_pass.read_line_o
gold-nomatch g_pass*.u_pass.issue_tag
gate-nomatch g_pass*.u_pass.issue_tag

[collect *]
group g_pass*
group *_o

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
pin *
