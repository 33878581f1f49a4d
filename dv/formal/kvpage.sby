[tasks]
passes induction
begin prove
drain induction
cover

[options]
timeout 1200
prove: mode prove
induction: mode prove
induction: depth 4
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
induction: smtbmc yices
cover: smtbmc yices

[script]
passes: read_slang -DASSUME_TABLE -DCHECK_LEMMAS -DCHECK_EXCLUSIVE -DCHECK_READS -F kvpage_formal.f --top lntl_kvpage_formal
begin: read_slang -DCHECK_BEGIN -F kvpage_formal.f --top lntl_kvpage_formal
drain: read_slang -DASSUME_TABLE -DCHECK_LEMMAS -DCHECK_DRAIN -F kvpage_formal.f --top lntl_kvpage_formal
cover: read_slang -F kvpage_formal.f --top lntl_kvpage_formal
prep -top lntl_kvpage_formal
flatten
memory_collect
cutpoint u_kvpage.u_event.queue_q u_kvpage.u_repair.queue_q u_kvpage.u_value_pass.g_key_ok_value.key_ok_q
setundef -undriven -anyseq

[files]
kvpage_formal.f
../../rtl/lntl_tab_pkg.sv
../../rtl/lntl_pkg.sv
../../rtl/lntl_kv_if.sv
../../rtl/lntl_kvcmd_if.sv
../../rtl/lntl_kvwr_if.sv
../../rtl/lntl_abort_if.sv
../../rtl/lntl_event_if.sv
../../rtl/lntl_secded_enc.sv
../../rtl/lntl_secded_dec.sv
../../rtl/lntl_kv_table.sv
../../rtl/lntl_kv_pass.sv
../../rtl/lntl_kv_fill.sv
../../rtl/lntl_kv_repair.sv
../../rtl/lntl_kv_event.sv
../../rtl/lntl_kvpage.sv
lntl_ram_line_free.sv
lntl_kvpage_formal.sv
