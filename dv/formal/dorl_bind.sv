bind dorl_ingress_ring_req dorl_ring_req_credit_check u_formal_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .flit_valid_i(flit_valid_i),
    .crd_o(crd_o),
    .fifo_count_i(32'(fifo_count)),
    .crd_owed_i(32'(crd_owed_q)),
    .crd_q_i(crd_q)
);

bind dorl_ingress_ring_rsp dorl_ring_rsp_credit_check u_formal_check (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .crd_i  (crd_i),
    .send_i (send),
    .crd_q_i(32'(crd_q))
);

bind dorl_trk dorl_trk_check u_formal_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid_i(req_valid_i),
    .req_i(req_i),
    .adm_wr_valid_o(adm_valid_o),
    .adm_wr_trk_o(adm_trk_o),
    .tp_req_valid_o(tp_req_valid_o),
    .tp_req_o(tp_req_o),
    .tp_req_ready_i(tp_req_ready_i),
    .tp_rsp_valid_i(tp_rsp_valid_i),
    .tp_rsp_i(tp_rsp_i),
    .crsp_valid_o(crsp_valid_o),
    .crsp_o(crsp_o),
    .crsp_ready_i(crsp_ready_i),
    .lrsp_req_valid_o(lrsp_req_valid_o),
    .lrsp_req_o(lrsp_req_o),
    .lrsp_req_ready_i(lrsp_req_ready_i),
    .rsv_timeout_o(rsv_timeout_o),
    .sop_open_valid_i(sop_open_valid_i),
    .sop_open_slot_i(sop_open_slot_i),
    .sop_open_set_i(sop_open_set_i),
    .sop_active_i(sop_active_i),
    .sop_set_i(sop_set_i),
    .tp_wait_i(tp_wait),
    .issue_ok_i(issue_ok),
    .trk_active_i(active),
    .trk_port_i(port),
    .trk_reserved_i(u_retry.u_rsv.rsv_q),
    .trk_rsv_src_i(u_retry.u_rsv.rsv_src_q),
    .rsv_grant_i(u_retry.u_rsv.grant_q),
    .rsv_grant_trk_i(u_retry.u_rsv.grant_trk_q),
    .rsv_grant_src_i(u_retry.u_rsv.grant_src_q),
    .free_count_i(u_retry.free_count),
    .port_count_i(u_retry.port_count)
);

bind dorl_ram_sp dorl_tag_check #(
    .Width(Width),
    .Kind (Kind)
) u_formal_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_i(req_i),
    .we_i(we_i),
    .wdata_i(wdata_i)
);
