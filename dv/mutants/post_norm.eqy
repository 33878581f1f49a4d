[gold]
read_slang -Wno-error=range-oob gold/rtl/lntl_tab_pkg.sv gold/rtl/lntl_pkg.sv gold/rtl/lntl_slice_if.sv gold/rtl/lntl_post_norm.sv gold/dv/mutants/lntl_post_norm_flat.sv --top lntl_post_norm_flat
prep -flatten -top lntl_post_norm_flat
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob gate/rtl/lntl_tab_pkg.sv gate/rtl/lntl_pkg.sv gate/rtl/lntl_slice_if.sv gate/rtl/lntl_post_norm.sv gold/dv/mutants/lntl_post_norm_flat.sv --top lntl_post_norm_flat
prep -flatten -top lntl_post_norm_flat
memory_map
opt_clean
setundef -zero -init

[collect *]
group u_norm.*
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
pin *
