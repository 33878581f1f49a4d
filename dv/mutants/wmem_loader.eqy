[gold]
read_slang -Wno-error=range-oob -Wno-error=index-oob gold/rtl/lntl_tab_pkg.sv gold/rtl/lntl_pkg.sv gold/rtl/lntl_crc32.sv gold/rtl/lntl_wmem_loader.sv --top lntl_wmem_loader
prep -flatten -top lntl_wmem_loader
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob -Wno-error=index-oob gate/rtl/lntl_tab_pkg.sv gate/rtl/lntl_pkg.sv gate/rtl/lntl_crc32.sv gate/rtl/lntl_wmem_loader.sv --top lntl_wmem_loader
prep -flatten -top lntl_wmem_loader
memory_map
opt_clean
setundef -zero -init

# The burst address and the beats left stay unmatched, so the partitions that hold them see
# that a burst short of both the page end and 256 beats is the last one.
[match *]
gold-nomatch next_offset
gate-nomatch next_offset
gold-nomatch next_addr
gate-nomatch next_addr
gold-nomatch issue_left
gate-nomatch issue_left

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
pin lntl_wmem_loader.ar_addr
pin lntl_wmem_loader.burst_beats
pin lntl_wmem_loader.issue
pin lntl_wmem_loader.next_page
pin lntl_wmem_loader.page_end
pin lntl_wmem_loader.short_image
pin lntl_wmem_loader.to_page
