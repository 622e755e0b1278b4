[tasks]
cover_events covers depth18
cover_fill covers depth19
cover_round covers depth36
order_line_write proofs depth34
order_line_read proofs depth34
order_set proofs depth32
sop_older proofs depth28
order_set_retry proofs depth28
issue_kept proofs depth28
one_response proofs depth18
alloc_once proofs depth25
port_count proofs depth24
count invariants
rsv_once proofs depth25
rsv_once_small proofs depth28
answer_bound proofs depth48
grant_bound proofs depth40

[options]
covers: mode cover
proofs: mode bmc
invariants: mode prove
invariants: depth 3
depth18: depth 18
depth19: depth 19
depth24: depth 24
depth25: depth 25
depth28: depth 28
depth32: depth 32
depth34: depth 34
depth36: depth 36
depth40: depth 40
depth48: depth 48
timeout 1200

[engines]
covers: smtbmc yices
proofs: abc bmc3 -c
invariants: smtbmc bitwuzla

[script]
cover_events: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCOVER_EVENTS -DWITH_SOP -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
cover_fill: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCOVER_FILL -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
cover_round: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCOVER_ROUND -DROUND_ENV -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
order_line_write: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCHECK_ORDER_LINE_WRITE -DWAIT_ONLY -DONE_SET -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
order_line_read: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCHECK_ORDER_LINE_READ -DWAIT_ONLY -DONE_SET -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
order_set: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCHECK_ORDER_SET -DWAIT_ONLY -DONE_SET -DWITH_SOP -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
order_set_retry: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCHECK_ORDER_SET -DONE_SET -DWITH_SOP -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
issue_kept: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCHECK_ISSUE_KEPT -DWAIT_ONLY -DWITH_SOP -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
sop_older: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCHECK_SOP_OLDER -DWAIT_ONLY -DONE_SET -DWITH_SOP -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
one_response: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCHECK_ONE_RESPONSE -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
alloc_once: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCHECK_ALLOC_ONCE -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
port_count: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCHECK_PORT_COUNT -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
count: read_slang -DDORL_FORMAL -DCHECK_COUNT -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
rsv_once: read_slang -DDORL_FORMAL -DCHECK_RSV_ONCE -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
rsv_once_small: read_slang -DDORL_FORMAL -DDORL_FORMAL_SMALL -DCHECK_RSV_ONCE -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
answer_bound: read_slang -DDORL_FORMAL -DCHECK_ANSWER_BOUND -DPROGRESS -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
grant_bound: read_slang -DDORL_FORMAL -DCHECK_GRANT_BOUND -DPROGRESS -I rtl/lib -f rtl/ring.f dorl_trk_formal.sv --top dorl_trk_formal
prep -top dorl_trk_formal
memory_map
opt -fast

[files]
dorl_trk_formal.sv
rtl ../../rtl
