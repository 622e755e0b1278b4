`include "dorl_assert.svh"

module dorl_ingress_ring
  import dorl_pkg::*;
#(
    parameter int unsigned NumLinkCauses = 4
) (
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

    output logic [NumPorts-1:0] req_valid_o,
    output line_req_t [NumPorts-1:0] req_o,
    input logic [NumPorts-1:0] req_ready_i,

    input logic [NumPorts-1:0] rsp_valid_i,
    input line_rsp_t [NumPorts-1:0] rsp_i,
    output logic [NumPorts-1:0] rsp_ready_o,

    output logic [NumPorts-1:0][NumLinkCauses-1:0] link_err_o,

    input logic [PartW:0] part_count_i,
    input logic init_done_i
);

  // link error causes, numbered as in the link error log
  localparam int unsigned CauseNoCredit = 0;
  localparam int unsigned CauseHdrParity = 1;
  localparam int unsigned CauseDataParity = 2;
  localparam int unsigned CauseRspCredit = 3;

  localparam int unsigned NumPairs = NumPorts / 2;

  logic [NumPorts-1:0] enc_want;
  logic [NumPorts-1:0] enc_grant;
  logic [NumPorts-1:0][LineBits-1:0] enc_line;
  logic [NumPairs-1:0][CheckBits-1:0] enc_check;
  logic init_done_q;

  // The configuration block forms the done flag from the slices' flags, so it is registered here
  // before it reaches any logic.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
    end
  end

  // one encoder per pair of ports
  for (genvar pair = 0; pair < NumPairs; pair++) begin : gen_pair
    dorl_ingress_ring_enc u_enc (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .want_i (enc_want[2*pair+:2]),
        .grant_o(enc_grant[2*pair+:2]),
        .line_i (enc_line[2*pair+:2]),
        .check_o(enc_check[pair])
    );
  end

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    logic cpl_valid;
    logic [SrcW-1:0] cpl_src;
    logic [TxnW-1:0] cpl_txn;
    logic [SliceW-1:0] cpl_slice;
    logic cpl_ready;

    dorl_ingress_ring_req #(
        .PortId(p)
    ) u_req (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .flit_valid_i(ring_req_valid_i[p]),
        .flit_hdr_i(ring_req_hdr_i[p]),
        .flit_data_i(ring_req_data_i[p]),
        .crd_o(ring_req_crd_o[p]),
        .req_valid_o(req_valid_o[p]),
        .req_o(req_o[p]),
        .req_ready_i(req_ready_i[p]),
        .cpl_valid_o(cpl_valid),
        .cpl_src_o(cpl_src),
        .cpl_txn_o(cpl_txn),
        .cpl_slice_o(cpl_slice),
        .cpl_ready_i(cpl_ready),
        .enc_want_o(enc_want[p]),
        .enc_grant_i(enc_grant[p]),
        .enc_line_o(enc_line[p]),
        .enc_check_i(enc_check[p/2]),
        .link_no_credit_o(link_err_o[p][CauseNoCredit]),
        .link_hdr_parity_o(link_err_o[p][CauseHdrParity]),
        .link_data_parity_o(link_err_o[p][CauseDataParity]),
        .part_count_i(part_count_i),
        .init_done_i(init_done_q)
    );

    dorl_ingress_ring_rsp u_rsp (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .rsp_valid_i(rsp_valid_i[p]),
        .rsp_i(rsp_i[p]),
        .rsp_ready_o(rsp_ready_o[p]),
        .cpl_valid_i(cpl_valid),
        .cpl_src_i(cpl_src),
        .cpl_txn_i(cpl_txn),
        .cpl_slice_i(cpl_slice),
        .cpl_ready_o(cpl_ready),
        .flit_valid_o(ring_rsp_valid_o[p]),
        .flit_hdr_o(ring_rsp_hdr_o[p]),
        .flit_data_o(ring_rsp_data_o[p]),
        .crd_i(ring_rsp_crd_i[p]),
        .link_rsp_credit_o(link_err_o[p][CauseRspCredit])
    );

    `DORL_ASSERT(rsp_for_port, rsp_valid_i[p] |-> (32'(rsp_i[p].port) == p))
  end

  if (NumLinkCauses != 4) begin : gen_cause_check
    $error("the ring ingress reports four link error causes");
  end

  if (NumPorts % 2 != 0) begin : gen_pair_check
    $error("the ring ingress shares an encoder between two ports");
  end

  `DORL_ASSERT_KNOWN(init_done_known, init_done_i)

endmodule
