bind dorl_core dorl_core_cover u_core_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid_i(req_valid_i),
    .req_i(req_i),
    .req_ready_o(req_ready_o),
    .rsp_valid_o(rsp_valid_o),
    .rsp_o(rsp_o),
    .rsp_ready_i(rsp_ready_i),
    .mem_awvalid_o(mem_awvalid_o),
    .mem_awready_i(mem_awready_i),
    .mem_wvalid_o(mem_wvalid_o),
    .mem_wready_i(mem_wready_i),
    .mem_bvalid_i(mem_bvalid_i),
    .mem_bready_o(mem_bready_o),
    .mem_bresp_i(mem_bresp_i),
    .mem_arvalid_o(mem_arvalid_o),
    .mem_arready_i(mem_arready_i),
    .mem_rvalid_i(mem_rvalid_i),
    .mem_rready_o(mem_rready_o),
    .mem_rresp_i(mem_rresp_i),
    .mem_ruser_i(mem_ruser_i),
    .apb_psel_i(apb_psel_i),
    .apb_penable_i(apb_penable_i),
    .apb_pready_o(apb_pready_o),
    .apb_pslverr_o(apb_pslverr_o),
    .notice_valid_o(notice_valid_o),
    .notice_ready_i(notice_ready_i)
);

bind dorl_cfg dorl_cfg_cover u_cfg_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .maint_start_o(maint_start_o),
    .maint_cmd_o(maint_cmd_o),
    .maint_err_i(maint_err_i)
);

bind dorl_data dorl_data_cover u_data_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .dop_valid_i(dop_valid_i),
    .dop_i(dop_i),
    .dop_ready_o(dop_ready_o),
    .hop_valid_i(hop_valid_i),
    .hop_i(hop_i),
    .hop_ready_o(hop_ready_o),
    .sop_dop_valid_i(sop_dop_valid_i),
    .sop_dop_i(sop_dop_i),
    .sop_dop_ready_o(sop_dop_ready_o),
    .devt_valid_o(devt_valid_o),
    .devt_o(devt_o),
    .data_err_valid_o(data_err_valid_o),
    .data_err_o(data_err_o)
);

bind dorl_tagpipe dorl_tagpipe_cover u_tagpipe_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .part_wr_valid_i(part_wr_valid_i),
    .part_wr_i(part_wr_i),
    .tp_req_valid_i(tp_req_valid_i),
    .tp_req_i(tp_req_i),
    .tp_req_ready_o(tp_req_ready_o),
    .sop_req_valid_i(sop_req_valid_i),
    .sop_req_i(sop_req_i),
    .sop_req_ready_o(sop_req_ready_o),
    .tp_rsp_valid_o(tp_rsp_valid_o),
    .tp_rsp_o(tp_rsp_o),
    .tag_err_valid_o(tag_err_valid_o),
    .tag_err_o(tag_err_o)
);

bind dorl_trk dorl_trk_cover u_trk_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .stash_drop_o(stash_drop_o)
);

bind dorl_fifo dorl_fifo_cover #(
    .Depth(Depth)
) u_fifo_cover (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .count_o(count_o)
);
