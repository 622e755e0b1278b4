`include "dorl_assert.svh"

module dorl_ingress_ring_port
  import dorl_pkg::*;
#(
    localparam int unsigned NumLinkCauses = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic ring_req_valid_i,
    input ring_req_hdr_t ring_req_hdr_i,
    input logic [LineBits-1:0] ring_req_data_i,
    output logic ring_req_crd_o,

    output logic ring_rsp_valid_o,
    output ring_rsp_hdr_t ring_rsp_hdr_o,
    output logic [LineBits-1:0] ring_rsp_data_o,
    input logic ring_rsp_crd_i,

    output logic req_valid_o,
    output line_req_t req_o,
    input logic req_ready_i,

    input logic rsp_valid_i,
    input line_rsp_t rsp_i,
    output logic rsp_ready_o,

    output logic [NumLinkCauses-1:0] link_err_o,

    input logic [PartW:0] part_count_i,
    input logic init_done_i
);

  // link error causes, numbered as in the link error log
  localparam int unsigned CauseNoCredit = 0;
  localparam int unsigned CauseHdrParity = 1;
  localparam int unsigned CauseDataParity = 2;
  localparam int unsigned CauseRspCredit = 3;

  logic cpl_valid;
  logic [SrcW-1:0] cpl_src;
  logic [TxnW-1:0] cpl_txn;
  logic [SliceW-1:0] cpl_slice;
  logic cpl_ready;

  dorl_ingress_ring_req u_req (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .flit_valid_i(ring_req_valid_i),
      .flit_hdr_i(ring_req_hdr_i),
      .flit_data_i(ring_req_data_i),
      .crd_o(ring_req_crd_o),
      .req_valid_o(req_valid_o),
      .req_o(req_o),
      .req_ready_i(req_ready_i),
      .cpl_valid_o(cpl_valid),
      .cpl_src_o(cpl_src),
      .cpl_txn_o(cpl_txn),
      .cpl_slice_o(cpl_slice),
      .cpl_ready_i(cpl_ready),
      .link_no_credit_o(link_err_o[CauseNoCredit]),
      .link_hdr_parity_o(link_err_o[CauseHdrParity]),
      .link_data_parity_o(link_err_o[CauseDataParity]),
      .part_count_i(part_count_i),
      .init_done_i(init_done_i)
  );

  dorl_ingress_ring_rsp u_rsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .rsp_valid_i(rsp_valid_i),
      .rsp_i(rsp_i),
      .rsp_ready_o(rsp_ready_o),
      .cpl_valid_i(cpl_valid),
      .cpl_src_i(cpl_src),
      .cpl_txn_i(cpl_txn),
      .cpl_slice_i(cpl_slice),
      .cpl_ready_o(cpl_ready),
      .flit_valid_o(ring_rsp_valid_o),
      .flit_hdr_o(ring_rsp_hdr_o),
      .flit_data_o(ring_rsp_data_o),
      .crd_i(ring_rsp_crd_i),
      .link_rsp_credit_o(link_err_o[CauseRspCredit])
  );

  `DORL_ASSERT(port_left_zero, req_valid_o |-> req_o.port == '0)
  `DORL_ASSERT_KNOWN(init_done_known, init_done_i)

endmodule
