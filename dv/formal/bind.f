dv/formal/dorl_formal_pkg.sv
dv/formal/dorl_ring_req_credit_check.sv
dv/formal/dorl_ring_rsp_credit_check.sv
dv/formal/dorl_trk_check.sv
dv/formal/dorl_tag_check.sv
dv/formal/dorl_bind.sv
