dv/cover/dorl_core_cover.sv
dv/cover/dorl_cfg_cover.sv
dv/cover/dorl_data_cover.sv
dv/cover/dorl_tagpipe_cover.sv
dv/cover/dorl_trk_cover.sv
dv/cover/dorl_fifo_cover.sv
dv/cover/dorl_cover_bind.sv
dv/cover/dorl_ingress_ring_cover.sv
dv/cover/dorl_retry_cover.sv
dv/cover/dorl_rsv_cover.sv
dv/cover/dorl_cover_bind_ring.sv
