[gold]
read_slang -Wno-error=range-oob -Wno-error=index-oob gold/rtl/lntl_tab_pkg.sv gold/rtl/lntl_pkg.sv gold/rtl/lntl_reg_if.sv gold/rtl/lntl_event_if.sv gold/rtl/lntl_csr_log.sv gold/rtl/lntl_csr.sv gold/dv/mutants/lntl_csr_flat.sv --top lntl_csr_flat
prep -flatten -top lntl_csr_flat
memory_map
opt_clean
setundef -zero -init

[gate]
read_slang -Wno-error=range-oob -Wno-error=index-oob gate/rtl/lntl_tab_pkg.sv gate/rtl/lntl_pkg.sv gate/rtl/lntl_reg_if.sv gate/rtl/lntl_event_if.sv gate/rtl/lntl_csr_log.sv gate/rtl/lntl_csr.sv gold/dv/mutants/lntl_csr_flat.sv --top lntl_csr_flat
prep -flatten -top lntl_csr_flat
memory_map
opt_clean
setundef -zero -init

# The APB phase register, the access handshake and the log read flag stay unmatched, so the
# partitions that hold them see that an access phase always follows a setup phase.
[match *]
gold-nomatch u_csr.log_seen_q
gate-nomatch u_csr.log_seen_q
gold-nomatch u_csr.captured_q
gate-nomatch u_csr.captured_q
gold-nomatch pready
gate-nomatch pready
gold-nomatch u_csr.pready
gate-nomatch u_csr.pready
gold-nomatch u_csr.done
gate-nomatch u_csr.done

[collect *]
group regs.*
group events*
group ev_*
group u_csr.log_rec*
group u_csr.log_data*
group u_csr.log_lost*
group u_csr.count_*
group u_csr.inc*
group u_csr.strobe_mask*
group u_csr.status*
group u_csr.pwdata*
group u_csr.prdata*
group u_csr.rdata*
group prdata*

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
pin lntl_csr_flat.pready
pin lntl_csr_flat.pready_late
pin lntl_csr_flat.u_csr.capture
pin lntl_csr_flat.u_csr.u_log.pop_i
