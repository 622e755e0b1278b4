`include "dorl_assert.svh"

module dorl_core
  import dorl_pkg::*;
#(
    parameter int unsigned NumLinkCauses = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0] req_valid_i,
    input line_req_t [NumPorts-1:0] req_i,
    output logic [NumPorts-1:0] req_ready_o,

    output logic [NumPorts-1:0] rsp_valid_o,
    output line_rsp_t [NumPorts-1:0] rsp_o,
    input logic [NumPorts-1:0] rsp_ready_i,

    input logic [NumPorts-1:0][NumLinkCauses-1:0] link_err_i,

    output logic [PartW:0] part_count_o,
    output logic init_done_o,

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
    output notice_t notice_o,
    input logic notice_ready_i,

    output logic irq_ce_o,
    output logic irq_ue_o,
    output logic irq_link_o,
    output logic irq_maint_o
);

  logic [NumSlices-1:0] slice_req_valid;
  line_req_t [NumSlices-1:0] slice_req;
  logic [NumSlices-1:0][NumPorts-1:0] slice_acc_trk;
  logic [NumSlices-1:0][NumPorts-1:0] slice_acc_rsp;
  logic [NumSlices-1:0][NumPorts-1:0] slice_rsp_valid;
  line_rsp_t [NumSlices-1:0][NumPorts-1:0] slice_rsp;
  logic [NumSlices-1:0][NumPorts-1:0] slice_rsp_ready;
  logic [NumSlices-1:0] slice_notice_valid;
  notice_t [NumSlices-1:0] slice_notice;
  logic [NumSlices-1:0] slice_notice_ready;
  logic [NumSlices-1:0] sreg_valid;
  sreg_req_t sreg;
  logic [NumSlices-1:0][31:0] sreg_rdata;
  slice_irq_t [NumSlices-1:0] slice_irq;
  logic [NumSlices-1:0] slice_init_done;
  cfg_glb_t cfg;
  logic part_wr_valid;
  part_wr_t part_wr;
  logic [NumPorts-1:0] refused;
  logic [NumPorts-1:0][SliceW-1:0] refused_slice;

  dorl_hash u_hash (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid_i),
      .req_i(req_i),
      .req_ready_o(req_ready_o),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o(rsp_o),
      .rsp_ready_i(rsp_ready_i),
      .slice_req_valid_o(slice_req_valid),
      .slice_req_o(slice_req),
      .slice_acc_trk_i(slice_acc_trk),
      .slice_acc_rsp_i(slice_acc_rsp),
      .slice_rsp_valid_i(slice_rsp_valid),
      .slice_rsp_i(slice_rsp),
      .slice_rsp_ready_o(slice_rsp_ready),
      .refused_o(refused),
      .refused_slice_o(refused_slice)
  );

  // maintenance command and completion
  logic maint_start;
  maint_cmd_t maint_cmd;
  logic [NumSlices-1:0] maint_done;
  logic [NumSlices-1:0] maint_err;

  for (genvar s = 0; s < NumSlices; s++) begin : gen_slice
    dorl_slice u_slice (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .slice_id_i(SliceW'(s)),
        .req_valid_i(slice_req_valid[s]),
        .req_i(slice_req[s]),
        .acc_trk_o(slice_acc_trk[s]),
        .acc_rsp_o(slice_acc_rsp[s]),
        .rsp_valid_o(slice_rsp_valid[s]),
        .rsp_o(slice_rsp[s]),
        .rsp_ready_i(slice_rsp_ready[s]),
        .mem_awvalid_o(mem_awvalid_o[s]),
        .mem_awready_i(mem_awready_i[s]),
        .mem_awid_o(mem_awid_o[s]),
        .mem_awaddr_o(mem_awaddr_o[s]),
        .mem_awlen_o(mem_awlen_o[s]),
        .mem_awsize_o(mem_awsize_o[s]),
        .mem_awburst_o(mem_awburst_o[s]),
        .mem_awuser_o(mem_awuser_o[s]),
        .mem_wvalid_o(mem_wvalid_o[s]),
        .mem_wready_i(mem_wready_i[s]),
        .mem_wdata_o(mem_wdata_o[s]),
        .mem_wstrb_o(mem_wstrb_o[s]),
        .mem_wlast_o(mem_wlast_o[s]),
        .mem_wuser_o(mem_wuser_o[s]),
        .mem_bvalid_i(mem_bvalid_i[s]),
        .mem_bready_o(mem_bready_o[s]),
        .mem_bid_i(mem_bid_i[s]),
        .mem_bresp_i(mem_bresp_i[s]),
        .mem_arvalid_o(mem_arvalid_o[s]),
        .mem_arready_i(mem_arready_i[s]),
        .mem_arid_o(mem_arid_o[s]),
        .mem_araddr_o(mem_araddr_o[s]),
        .mem_arlen_o(mem_arlen_o[s]),
        .mem_arsize_o(mem_arsize_o[s]),
        .mem_arburst_o(mem_arburst_o[s]),
        .mem_aruser_o(mem_aruser_o[s]),
        .mem_rvalid_i(mem_rvalid_i[s]),
        .mem_rready_o(mem_rready_o[s]),
        .mem_rid_i(mem_rid_i[s]),
        .mem_rdata_i(mem_rdata_i[s]),
        .mem_rresp_i(mem_rresp_i[s]),
        .mem_rlast_i(mem_rlast_i[s]),
        .mem_ruser_i(mem_ruser_i[s]),
        .notice_valid_o(slice_notice_valid[s]),
        .notice_o(slice_notice[s]),
        .notice_ready_i(slice_notice_ready[s]),
        .cfg_i(cfg),
        .part_wr_valid_i(part_wr_valid),
        .part_wr_i(part_wr),
        .sreg_valid_i(sreg_valid[s]),
        .sreg_i(sreg),
        .sreg_rdata_o(sreg_rdata[s]),
        .irq_o(slice_irq[s]),
        .init_done_o(slice_init_done[s]),
        .maint_start_i(maint_start),
        .maint_cmd_i(maint_cmd),
        .maint_done_o(maint_done[s]),
        .maint_err_o(maint_err[s])
    );
  end

  dorl_cfg #(
      .NumLinkCauses(NumLinkCauses)
  ) u_cfg (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .apb_psel_i(apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i(apb_pwrite_i),
      .apb_paddr_i(apb_paddr_i),
      .apb_pwdata_i(apb_pwdata_i),
      .apb_pready_o(apb_pready_o),
      .apb_prdata_o(apb_prdata_o),
      .apb_pslverr_o(apb_pslverr_o),
      .cfg_o(cfg),
      .part_wr_valid_o(part_wr_valid),
      .part_wr_o(part_wr),
      .sreg_valid_o(sreg_valid),
      .sreg_o(sreg),
      .sreg_rdata_i(sreg_rdata),
      .slice_irq_i(slice_irq),
      .slice_init_done_i(slice_init_done),
      .link_err_i(link_err_i),
      .refused_i(refused),
      .refused_slice_i(refused_slice),
      .init_done_o(init_done_o),
      .irq_ce_o(irq_ce_o),
      .irq_ue_o(irq_ue_o),
      .irq_link_o(irq_link_o),
      .maint_start_o(maint_start),
      .maint_cmd_o(maint_cmd),
      .maint_done_i(maint_done),
      .maint_err_i(maint_err),
      .irq_maint_o(irq_maint_o)
  );

  assign part_count_o = cfg.part_count;

  dorl_notice_arb u_notice_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_notice_valid_i(slice_notice_valid),
      .slice_notice_i(slice_notice),
      .slice_notice_ready_o(slice_notice_ready),
      .notice_valid_o(notice_valid_o),
      .notice_o(notice_o),
      .notice_ready_i(notice_ready_i)
  );

  `DORL_ASSERT(no_request_before_init, !init_done_o |-> !(|slice_req_valid))

endmodule
