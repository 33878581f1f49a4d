# The softmax under its unit bench top, flattened to an AIGER file for ABC's dsec. Every register
# starts at zero in both copies, and x and undriven bits become zero.
read_slang -Wno-error=range-oob -Wno-error=index-oob -F rtl/lntl_smax.f dv/units/smax/tb_smax.sv --top tb_smax
prep -flatten -top tb_smax
memory_map
opt_clean
setundef -zero
setundef -zero -init
async2sync
techmap
opt -fast
dffunmap
aigmap
opt_clean
setundef -zero
write_aiger -zinit design.aig
