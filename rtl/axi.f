-f rtl/core.f
rtl/front/dorl_ingress_axi_order.sv
rtl/front/dorl_ingress_axi_burst.sv
rtl/front/dorl_ingress_axi_rd.sv
rtl/front/dorl_ingress_axi_wr.sv
rtl/front/dorl_ingress_axi_b.sv
rtl/front/dorl_ingress_axi_port.sv
rtl/front/dorl_ingress_axi.sv
rtl/top/axi/dorl_top.sv
