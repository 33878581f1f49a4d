[gold]
read_slang -Wno-error=range-oob -Wno-error=index-oob -F gold/rtl/lntl_smax.f gold/dv/units/smax/tb_smax.sv --top tb_smax
prep -flatten -top tb_smax
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob -Wno-error=index-oob -F gate/rtl/lntl_smax.f gate/dv/units/smax/tb_smax.sv --top tb_smax
prep -flatten -top tb_smax
memory_map
opt_clean
setundef -zero -init

[match *]
gold-nomatch u_smax.close_*
gate-nomatch u_smax.close_*
gold-nomatch u_smax.rise
gate-nomatch u_smax.rise
gold-nomatch u_smax.closing
gate-nomatch u_smax.closing

[collect *]
group u_smax.g_num*
group u_smax.g_lane*
group u_smax.u_*
group u_smax.entry_*
group u_smax.records_q*
group u_smax.record_*
group u_smax.num_*
group u_smax.den_*
group value*
group ovec*
group score*
group root.*
group u_smax.quot*
group u_smax.score_*
group u_smax.weight*
group u_smax.product_q*
group u_smax.take_step*
group u_smax.v1_q*
group u_smax.v2_q*
group u_smax.v3_q*

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
pin tb_smax.u_smax.records_q.0
pin tb_smax.u_smax.record_done_q
pin tb_smax.u_smax.run_q
pin tb_smax.u_smax.run_valid_q
pin tb_smax.abort_if.idle
pin tb_smax.idle
