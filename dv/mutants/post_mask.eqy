[gold]
read_slang -Wno-error=range-oob -Wno-error=index-oob gold/rtl/lntl_tab_pkg.sv gold/rtl/lntl_pkg.sv gold/rtl/lntl_ctl_pkg.sv gold/rtl/lntl_post_mask.sv --top lntl_post_mask
prep -flatten -top lntl_post_mask
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob -Wno-error=index-oob gate/rtl/lntl_tab_pkg.sv gate/rtl/lntl_pkg.sv gate/rtl/lntl_ctl_pkg.sv gate/rtl/lntl_post_mask.sv --top lntl_post_mask
prep -flatten -top lntl_post_mask
memory_map
opt_clean
setundef -zero -init

[collect *]
group *

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
pin *
