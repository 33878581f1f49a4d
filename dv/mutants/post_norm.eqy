[gold]
read_slang -Wno-error=range-oob -Wno-error=index-oob gold/rtl/lntl_tab_pkg.sv gold/rtl/lntl_pkg.sv gold/rtl/lntl_slice_if.sv gold/rtl/lntl_post_norm.sv gold/dv/mutants/lntl_post_norm_flat.sv --top lntl_post_norm_flat
prep -flatten -top lntl_post_norm_flat
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob -Wno-error=index-oob gate/rtl/lntl_tab_pkg.sv gate/rtl/lntl_pkg.sv gate/rtl/lntl_slice_if.sv gate/rtl/lntl_post_norm.sv gold/dv/mutants/lntl_post_norm_flat.sv --top lntl_post_norm_flat
prep -flatten -top lntl_post_norm_flat
memory_map
opt_clean
setundef -zero -init

[collect *]
group u_norm.x_q*
group u_norm.exp_q*
group u_norm.neg_q*
group u_norm.zero_q*
group u_norm.top_*
group u_norm.gain_*
group u_norm.s1_*
group u_norm.e1_*
group u_norm.e2_*
group u_norm.e3_*
group u_norm.e4_*
group u_norm.x_done_q*
group u_norm.add_wide*
group u_norm.x_new*
group u_norm.state_q*
group u_norm.group_q*
group u_norm.norm_done*
group u_norm.term_*
group u_norm.tree*
group u_norm.total_*
group u_norm.top_bias_q*
group u_norm.eighths*
group u_norm.out_*
group gain*
group result*
group h_o*
group root.*

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
pin lntl_post_norm_flat.u_norm.h_q
