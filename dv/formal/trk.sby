[tasks]
cover_events
order_line_write
order_line_read
order_set
sop_older
one_response
alloc_once
port_count
rsv_once
answer_bound
grant_bound

[options]
cover_events: mode cover
~cover_events: mode bmc
depth 15
timeout 420

[engines]
cover_events: smtbmc yices
~cover_events: abc bmc3

[script]
cover_events: read_slang -DDORL_FORMAL -DCOVER_EVENTS -DWITH_SOP -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
order_line_write: read_slang -DDORL_FORMAL -DCHECK_ORDER_LINE_WRITE -DWAIT_ONLY -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
order_line_read: read_slang -DDORL_FORMAL -DCHECK_ORDER_LINE_READ -DWAIT_ONLY -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
order_set: read_slang -DDORL_FORMAL -DCHECK_ORDER_SET -DWAIT_ONLY -DWITH_SOP -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
sop_older: read_slang -DDORL_FORMAL -DCHECK_SOP_OLDER -DWAIT_ONLY -DWITH_SOP -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
one_response: read_slang -DDORL_FORMAL -DCHECK_ONE_RESPONSE -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
alloc_once: read_slang -DDORL_FORMAL -DCHECK_ALLOC_ONCE -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
port_count: read_slang -DDORL_FORMAL -DCHECK_PORT_COUNT -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
rsv_once: read_slang -DDORL_FORMAL -DCHECK_RSV_ONCE -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
answer_bound: read_slang -DDORL_FORMAL -DCHECK_ANSWER_BOUND -DPROGRESS -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
grant_bound: read_slang -DDORL_FORMAL -DCHECK_GRANT_BOUND -DPROGRESS -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
prep -top dorl_trk_formal
memory_map
opt -fast

[files]
dorl_trk_formal.sv
rtl ../../rtl
