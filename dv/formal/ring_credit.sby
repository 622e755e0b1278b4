[tasks]
req_credits
rsp_credits

[options]
mode prove
depth 12
timeout 1200
req_credits: append 0
rsp_credits: append 0

[engines]
smtbmc yices

[script]
req_credits: read_slang -DDORL_FORMAL -DCHECK_REQ_CREDITS -I rtl/lib -f rtl/ring.f dorl_ring_credit_formal.sv --top dorl_ring_credit_formal
rsp_credits: read_slang -DDORL_FORMAL -DCHECK_RSP_CREDITS -I rtl/lib -f rtl/ring.f dorl_ring_credit_formal.sv --top dorl_ring_credit_formal
prep -top dorl_ring_credit_formal

[files]
dorl_ring_credit_formal.sv
rtl ../../rtl
