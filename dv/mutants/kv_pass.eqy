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

# The running flag and the issue and advance strobes stay unmatched beside the loaded flag, so
# each partition that reads the loaded flag also holds the flag that gates every read of it.
[match *]
gold-nomatch g_pass*.u_pass.active_q
gate-nomatch g_pass*.u_pass.active_q
gold-nomatch g_pass*.u_pass.issue
gate-nomatch g_pass*.u_pass.issue
gold-nomatch g_pass*.u_pass.advance
gate-nomatch g_pass*.u_pass.advance
gold-nomatch g_pass*.u_pass.head_done
gate-nomatch g_pass*.u_pass.head_done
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
group *_o
group g_pass*.u_pass.*_i*
group g_pass*.u_pass.push_high*
group g_pass*.stream.*
group g_pass*.u_pass.g_key_ok_value.*

[strategy sat]
use sat
depth 3

# The partitions that hold the loaded flag go to PDR, because the flags may differ while the
# player is stopped and induction from an arbitrary state cannot see that.
[strategy pdr]
use sby
engine abc pdr
pin lntl_kv_pass_flat.g_pass.0.u_pass.remaining_q
pin lntl_kv_pass_flat.g_pass.0.u_pass.s1_tag_q.0
pin lntl_kv_pass_flat.g_pass.0.u_pass.s1_tag_q.1
pin lntl_kv_pass_flat.g_pass.0.u_pass.s1_tag_q.3
pin lntl_kv_pass_flat.g_pass.0.u_pass.s1_tag_q.10
pin lntl_kv_pass_flat.g_pass.0.u_pass.s1_tag_q.12
pin lntl_kv_pass_flat.g_pass.0.u_pass.s1_tag_q.14
pin lntl_kv_pass_flat.g_pass.0.u_pass.s1_tag_q.15
pin lntl_kv_pass_flat.g_pass.0.u_pass.s1_tag_q.16
pin lntl_kv_pass_flat.g_pass.1.u_pass.remaining_q
pin lntl_kv_pass_flat.g_pass.1.u_pass.s1_tag_q.0
pin lntl_kv_pass_flat.g_pass.1.u_pass.s1_tag_q.1
pin lntl_kv_pass_flat.g_pass.1.u_pass.s1_tag_q.3
pin lntl_kv_pass_flat.g_pass.1.u_pass.s1_tag_q.10
pin lntl_kv_pass_flat.g_pass.1.u_pass.s1_tag_q.12
pin lntl_kv_pass_flat.g_pass.1.u_pass.s1_tag_q.14
pin lntl_kv_pass_flat.g_pass.1.u_pass.s1_tag_q.15
pin lntl_kv_pass_flat.g_pass.1.u_pass.s1_tag_q.16
pin lntl_kv_pass_flat.result_data_o
