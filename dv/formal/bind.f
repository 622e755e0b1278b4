dv/formal/dorl_ring_credit_check.sv
dv/formal/dorl_trk_check.sv
dv/formal/dorl_bind.sv
