-f rtl/core.f
rtl/front/dorl_ingress_ring_fifo.sv
rtl/front/dorl_ingress_ring_req.sv
rtl/front/dorl_ingress_ring_rsp.sv
rtl/front/dorl_ingress_ring_port.sv
rtl/front/dorl_ingress_ring.sv
rtl/top/ring/dorl_top.sv
