bind dorl_ingress_ring dorl_ingress_ring_cover #(
    .NumLinkCauses(NumLinkCauses)
) u_ingress_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .ring_req_valid_i(ring_req_valid_i),
    .ring_req_hdr_i(ring_req_hdr_i),
    .ring_req_crd_o(ring_req_crd_o),
    .ring_rsp_valid_o(ring_rsp_valid_o),
    .ring_rsp_hdr_o(ring_rsp_hdr_o),
    .ring_rsp_crd_i(ring_rsp_crd_i),
    .link_err_o(link_err_o),
    .part_count_i(part_count_i)
);

bind dorl_core dorl_retry_cover u_retry_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid_i(req_valid_i),
    .req_i(req_i),
    .req_ready_o(req_ready_o),
    .rsp_valid_o(rsp_valid_o),
    .rsp_o(rsp_o),
    .rsp_ready_i(rsp_ready_i)
);

bind dorl_trk dorl_rsv_cover u_rsv_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .rsv_timeout_o(rsv_timeout_o)
);
