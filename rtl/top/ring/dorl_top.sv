module dorl_top
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0] ring_req_valid_i,
    input ring_req_hdr_t [NumPorts-1:0] ring_req_hdr_i,
    input logic [NumPorts-1:0][LineBits-1:0] ring_req_data_i,
    output logic [NumPorts-1:0] ring_req_crd_o,

    output logic [NumPorts-1:0] ring_rsp_valid_o,
    output ring_rsp_hdr_t [NumPorts-1:0] ring_rsp_hdr_o,
    output logic [NumPorts-1:0][LineBits-1:0] ring_rsp_data_o,
    input logic [NumPorts-1:0] ring_rsp_crd_i,

    output logic [NumSlices-1:0] mem_awvalid_o,
    input logic [NumSlices-1:0] mem_awready_i,
    output logic [NumSlices-1:0][MemIdW-1:0] mem_awid_o,
    output logic [NumSlices-1:0][AddrW-1:0] mem_awaddr_o,
    output logic [NumSlices-1:0][7:0] mem_awlen_o,
    output logic [NumSlices-1:0][2:0] mem_awsize_o,
    output logic [NumSlices-1:0][1:0] mem_awburst_o,
    output logic [NumSlices-1:0][MemUserW-1:0] mem_awuser_o,
    output logic [NumSlices-1:0] mem_wvalid_o,
    input logic [NumSlices-1:0] mem_wready_i,
    output logic [NumSlices-1:0][AxiDataW-1:0] mem_wdata_o,
    output logic [NumSlices-1:0][AxiStrbW-1:0] mem_wstrb_o,
    output logic [NumSlices-1:0] mem_wlast_o,
    output logic [NumSlices-1:0] mem_wuser_o,
    input logic [NumSlices-1:0] mem_bvalid_i,
    output logic [NumSlices-1:0] mem_bready_o,
    input logic [NumSlices-1:0][MemIdW-1:0] mem_bid_i,
    input logic [NumSlices-1:0][1:0] mem_bresp_i,
    output logic [NumSlices-1:0] mem_arvalid_o,
    input logic [NumSlices-1:0] mem_arready_i,
    output logic [NumSlices-1:0][MemIdW-1:0] mem_arid_o,
    output logic [NumSlices-1:0][AddrW-1:0] mem_araddr_o,
    output logic [NumSlices-1:0][7:0] mem_arlen_o,
    output logic [NumSlices-1:0][2:0] mem_arsize_o,
    output logic [NumSlices-1:0][1:0] mem_arburst_o,
    output logic [NumSlices-1:0][MemUserW-1:0] mem_aruser_o,
    input logic [NumSlices-1:0] mem_rvalid_i,
    output logic [NumSlices-1:0] mem_rready_o,
    input logic [NumSlices-1:0][MemIdW-1:0] mem_rid_i,
    input logic [NumSlices-1:0][AxiDataW-1:0] mem_rdata_i,
    input logic [NumSlices-1:0][1:0] mem_rresp_i,
    input logic [NumSlices-1:0] mem_rlast_i,
    input logic [NumSlices-1:0] mem_ruser_i,

    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [ApbAddrW-1:0] apb_paddr_i,
    input logic [31:0] apb_pwdata_i,
    output logic apb_pready_o,
    output logic [31:0] apb_prdata_o,
    output logic apb_pslverr_o,

    output logic notice_valid_o,
    output logic [StashTgtW-1:0] notice_tgt_o,
    output logic [AddrW-1:0] notice_addr_o,
    output logic [PartW-1:0] notice_part_o,
    input logic notice_ready_i,

    output logic irq_ce_o,
    output logic irq_ue_o,
    output logic irq_link_o,
    output logic irq_maint_o
);

  localparam int unsigned NumLinkCauses = 4;

  logic rst_n;
  logic [NumPorts-1:0] req_valid;
  line_req_t [NumPorts-1:0] req;
  logic [NumPorts-1:0] req_ready;
  logic [NumPorts-1:0] rsp_valid;
  line_rsp_t [NumPorts-1:0] rsp;
  logic [NumPorts-1:0] rsp_ready;
  logic [NumPorts-1:0][NumLinkCauses-1:0] link_err;
  logic [PartW:0] part_count;
  logic init_done;
  notice_t notice;

  dorl_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  dorl_ingress_ring #(
      .NumLinkCauses(NumLinkCauses)
  ) u_ingress (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .ring_req_valid_i(ring_req_valid_i),
      .ring_req_hdr_i(ring_req_hdr_i),
      .ring_req_data_i(ring_req_data_i),
      .ring_req_crd_o(ring_req_crd_o),
      .ring_rsp_valid_o(ring_rsp_valid_o),
      .ring_rsp_hdr_o(ring_rsp_hdr_o),
      .ring_rsp_data_o(ring_rsp_data_o),
      .ring_rsp_crd_i(ring_rsp_crd_i),
      .req_valid_o(req_valid),
      .req_o(req),
      .req_ready_i(req_ready),
      .rsp_valid_i(rsp_valid),
      .rsp_i(rsp),
      .rsp_ready_o(rsp_ready),
      .link_err_o(link_err),
      .part_count_i(part_count),
      .init_done_i(init_done)
  );

  dorl_core #(
      .NumLinkCauses(NumLinkCauses)
  ) u_core (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .req_valid_i(req_valid),
      .req_i(req),
      .req_ready_o(req_ready),
      .rsp_valid_o(rsp_valid),
      .rsp_o(rsp),
      .rsp_ready_i(rsp_ready),
      .link_err_i(link_err),
      .part_count_o(part_count),
      .init_done_o(init_done),
      .mem_awvalid_o(mem_awvalid_o),
      .mem_awready_i(mem_awready_i),
      .mem_awid_o(mem_awid_o),
      .mem_awaddr_o(mem_awaddr_o),
      .mem_awlen_o(mem_awlen_o),
      .mem_awsize_o(mem_awsize_o),
      .mem_awburst_o(mem_awburst_o),
      .mem_awuser_o(mem_awuser_o),
      .mem_wvalid_o(mem_wvalid_o),
      .mem_wready_i(mem_wready_i),
      .mem_wdata_o(mem_wdata_o),
      .mem_wstrb_o(mem_wstrb_o),
      .mem_wlast_o(mem_wlast_o),
      .mem_wuser_o(mem_wuser_o),
      .mem_bvalid_i(mem_bvalid_i),
      .mem_bready_o(mem_bready_o),
      .mem_bid_i(mem_bid_i),
      .mem_bresp_i(mem_bresp_i),
      .mem_arvalid_o(mem_arvalid_o),
      .mem_arready_i(mem_arready_i),
      .mem_arid_o(mem_arid_o),
      .mem_araddr_o(mem_araddr_o),
      .mem_arlen_o(mem_arlen_o),
      .mem_arsize_o(mem_arsize_o),
      .mem_arburst_o(mem_arburst_o),
      .mem_aruser_o(mem_aruser_o),
      .mem_rvalid_i(mem_rvalid_i),
      .mem_rready_o(mem_rready_o),
      .mem_rid_i(mem_rid_i),
      .mem_rdata_i(mem_rdata_i),
      .mem_rresp_i(mem_rresp_i),
      .mem_rlast_i(mem_rlast_i),
      .mem_ruser_i(mem_ruser_i),
      .apb_psel_i(apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i(apb_pwrite_i),
      .apb_paddr_i(apb_paddr_i),
      .apb_pwdata_i(apb_pwdata_i),
      .apb_pready_o(apb_pready_o),
      .apb_prdata_o(apb_prdata_o),
      .apb_pslverr_o(apb_pslverr_o),
      .notice_valid_o(notice_valid_o),
      .notice_o(notice),
      .notice_ready_i(notice_ready_i),
      .irq_ce_o(irq_ce_o),
      .irq_ue_o(irq_ue_o),
      .irq_link_o(irq_link_o),
      .irq_maint_o(irq_maint_o)
  );

  assign notice_tgt_o  = notice.tgt;
  assign notice_addr_o = {notice.addr, {LineOffW{1'b0}}};
  assign notice_part_o = notice.part;

endmodule
