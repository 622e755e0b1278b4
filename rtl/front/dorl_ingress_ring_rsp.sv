`include "dorl_assert.svh"

module dorl_ingress_ring_rsp
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic rsp_valid_i,
    input line_rsp_t rsp_i,
    output logic rsp_ready_o,

    input logic cpl_valid_i,
    input logic [SrcW-1:0] cpl_src_i,
    input logic [TxnW-1:0] cpl_txn_i,
    input logic [SliceW-1:0] cpl_slice_i,
    output logic cpl_ready_o,

    output logic flit_valid_o,
    output ring_rsp_hdr_t flit_hdr_o,
    output logic [LineBits-1:0] flit_data_o,
    input logic crd_i,

    output logic link_rsp_credit_o
);

  localparam int unsigned MaxCredits = 8;
  localparam int unsigned CrdW = $clog2(MaxCredits + 1);

  logic [CrdW-1:0] crd_q;
  logic crd_excess;
  logic [1:0] grant;
  logic grant_idx;
  logic send;
  logic [LineBits-1:0] line_data;
  logic line_bad;
  logic is_data;
  ring_rsp_hdr_t rsp_hdr;
  logic [LineBits-1:0] rsp_data;
  ring_rsp_hdr_t cpl_hdr;
  ring_rsp_hdr_t body;
  ring_rsp_hdr_t hdr;
  logic [LineBits-1:0] data;
  logic flit_valid_q;
  ring_rsp_hdr_t flit_hdr_q;
  logic [LineBits-1:0] flit_data_q;
  logic link_rsp_credit_q;
  logic [PortW-1:0] unused_port;

  // slice responses and own error completions share the link
  dorl_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i({cpl_valid_i, rsp_valid_i} & {2{crd_q != '0}}),
      .advance_i(1'b1),
      .gnt_o(grant),
      .idx_o(grant_idx),
      .valid_o(send)
  );

  assign rsp_ready_o = grant[0];
  assign cpl_ready_o = grant[1];

  dorl_egress_chk u_chk (
      .code_i(rsp_i.data),
      .data_o(line_data),
      .bad_o (line_bad)
  );

  // slice response to flit
  assign is_data = (rsp_i.kind == RspData);

  always_comb begin
    rsp_hdr = '0;
    rsp_hdr.kind = ring_rsp_kind_e'(rsp_i.kind);
    unique case (rsp_i.status)
      StsOk: rsp_hdr.status = RingStsOk;
      StsRefused: rsp_hdr.status = RingStsErr;
      default: rsp_hdr.status = RingStsMemErr;
    endcase
    rsp_hdr.poison = is_data && (rsp_i.poison || line_bad);
    rsp_hdr.txn = rsp_i.txn;
    rsp_hdr.src = rsp_i.src;
    rsp_hdr.slice = 3'(rsp_i.slice);
    rsp_data = is_data ? line_data : '0;
  end

  // error completion to flit
  always_comb begin
    cpl_hdr = '0;
    cpl_hdr.kind = RingRspComp;
    cpl_hdr.status = RingStsErr;
    cpl_hdr.txn = cpl_txn_i;
    cpl_hdr.src = cpl_src_i;
    cpl_hdr.slice = 3'(cpl_slice_i);
  end

  // even parity over data and over the whole header
  always_comb begin
    body = grant_idx ? cpl_hdr : rsp_hdr;
    data = grant_idx ? '0 : rsp_data;
    body.data_parity = ^data;
    hdr = body;
    hdr.hdr_parity = ^body;
  end

  // port register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q <= 1'b0;
      flit_hdr_q   <= '0;
    end else begin
      flit_valid_q <= send;
      if (send) begin
        flit_hdr_q <= hdr;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      flit_data_q <= data;
    end
  end

  assign flit_valid_o = flit_valid_q;
  assign flit_hdr_o   = flit_hdr_q;
  assign flit_data_o  = flit_data_q;

  // a credit beyond the eight the receiver may hand out is ignored
  assign crd_excess   = crd_i && !send && (crd_q == CrdW'(MaxCredits));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q <= '0;
      link_rsp_credit_q <= 1'b0;
    end else begin
      crd_q <= crd_q + CrdW'(crd_i && !crd_excess) - CrdW'(send);
      link_rsp_credit_q <= crd_excess;
    end
  end

  assign link_rsp_credit_o = link_rsp_credit_q;
  assign unused_port = rsp_i.port;

  `DORL_ASSERT(send_has_credit, send |-> crd_q != '0)
  `DORL_ASSERT(credit_range, crd_q <= CrdW'(MaxCredits))
  `DORL_ASSERT(rsp_ready_needs_valid, rsp_ready_o |-> rsp_valid_i)
  `DORL_ASSERT(cpl_ready_needs_valid, cpl_ready_o |-> cpl_valid_i)
  `DORL_ASSERT_KNOWN(crd_known, crd_i)
  `DORL_ASSERT(rsp_known, rsp_valid_i |-> !$isunknown({rsp_i.kind, rsp_i.status, rsp_i.src,
                                                       rsp_i.txn}))
  `DORL_ASSERT(flit_parity_even,
               flit_valid_o |-> !(^flit_hdr_o) && !(^{flit_data_o, flit_hdr_o.data_parity}))

endmodule
