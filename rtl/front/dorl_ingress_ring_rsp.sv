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
  logic [CrdW-1:0] crd_next;
  logic crd_excess;
  logic grant_q;
  logic grant_d;
  logic arrive_q;
  logic send_rsp;
  logic send_cpl;
  logic send;
  logic [LineBits-1:0] line_data;
  logic line_bad;
  logic line_parity;
  logic is_data;
  ring_rsp_hdr_t rsp_hdr;
  ring_rsp_hdr_t cpl_hdr;
  ring_rsp_hdr_t body;
  ring_rsp_hdr_t flit_hdr_d;
  logic flit_valid_q;
  ring_rsp_hdr_t flit_hdr_q;
  logic [LineBits-1:0] flit_data_q;
  logic link_rsp_credit_q;
  logic [PortW-1:0] unused_port;

  // A grant lets the crossbar load a response that is taken one cycle later
  // without back-pressure, so each grant holds a credit until then. Own error
  // completions use the cycles that no granted response arrives in.
  assign send_rsp = rsp_valid_i;
  assign send_cpl = cpl_valid_i && !rsp_valid_i && (crd_q > CrdW'(grant_q));
  assign send = send_rsp || send_cpl;
  assign cpl_ready_o = send_cpl;

  assign crd_excess = crd_i && !send && (crd_q == CrdW'(MaxCredits));
  assign crd_next = crd_q + CrdW'(crd_i && !crd_excess) - CrdW'(send);

  // a waiting completion that lost this cycle holds the next grant back
  assign grant_d = (crd_next > CrdW'(grant_q)) && !(cpl_valid_i && !send_cpl);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q <= '0;
      grant_q <= 1'b0;
      arrive_q <= 1'b0;
      link_rsp_credit_q <= 1'b0;
    end else begin
      crd_q <= crd_next;
      grant_q <= grant_d;
      arrive_q <= grant_q;
      link_rsp_credit_q <= crd_excess;
    end
  end

  assign rsp_ready_o = grant_q;
  assign link_rsp_credit_o = link_rsp_credit_q;

  dorl_egress_chk u_chk (
      .code_i  (rsp_i.data),
      .data_o  (line_data),
      .bad_o   (line_bad),
      .parity_o(line_parity)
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
    rsp_hdr.data_parity = is_data && line_parity;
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

  always_comb begin
    body = send_rsp ? rsp_hdr : cpl_hdr;
    flit_hdr_d = body;
    flit_hdr_d.hdr_parity = ^body;
  end

  // port register, the data of any flit but a data response is zero
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flit_valid_q <= 1'b0;
      flit_hdr_q   <= '0;
    end else begin
      flit_valid_q <= send;
      flit_hdr_q   <= flit_hdr_d;
    end
  end

  always_ff @(posedge clk_i) begin
    flit_data_q <= line_data & {LineBits{send_rsp && is_data}};
  end

  assign flit_valid_o = flit_valid_q;
  assign flit_hdr_o   = flit_hdr_q;
  assign flit_data_o  = flit_data_q;
  assign unused_port  = rsp_i.port;

  `DORL_ASSERT(rsp_granted, rsp_valid_i |-> arrive_q)
  `DORL_ASSERT(rsp_has_credit, rsp_valid_i |-> crd_q != '0)
  `DORL_ASSERT(send_has_credit, send |-> crd_q != '0)
  `DORL_ASSERT(credit_range, crd_q <= CrdW'(MaxCredits))
  `DORL_ASSERT(grant_covered, grant_q |-> crd_q != '0)
  `DORL_ASSERT(cpl_ready_needs_valid, cpl_ready_o |-> cpl_valid_i)
  `DORL_ASSERT_KNOWN(crd_known, crd_i)
  `DORL_ASSERT(rsp_known, rsp_valid_i |-> !$isunknown({rsp_i.kind, rsp_i.status, rsp_i.src,
                                                       rsp_i.txn}))
  `DORL_ASSERT(flit_parity_even,
               flit_valid_o |-> !(^flit_hdr_o) && !(^{flit_data_o, flit_hdr_o.data_parity}))

endmodule
