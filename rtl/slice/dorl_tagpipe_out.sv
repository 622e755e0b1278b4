`include "dorl_assert.svh"

module dorl_tagpipe_out
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,

    input logic t3_valid_i,
    input tp_req_t t3_req_i,
    input tp_rsp_t cmp_rsp_i,

    output logic tp_rsp_valid_o,
    output tp_rsp_t tp_rsp_o,
    output logic hop_valid_o,
    output data_op_t hop_o,
    input logic hop_ready_i
);

  // the entry fields of the request are used by the decision alone
  logic unused_req;
  assign unused_req = ^{
    t3_req_i.full, t3_req_i.poison, t3_req_i.way, t3_req_i.state, t3_req_i.dirty, t3_req_i.scope,
    t3_req_i.source
  };

  // Results leave a register one cycle after T3. A read hit that holds a response credit is
  // formed into a data op at T3 when the op register is free or being taken.
  tp_rsp_t rsp_next;
  logic rsp_valid_q;
  tp_rsp_t rsp_q;
  logic hop_valid_q;
  data_op_t hop_q;
  logic hop_form;

  assign hop_form = t3_valid_i && cmp_rsp_i.result == TpHit && t3_req_i.kind == TpLookup &&
      t3_req_i.op == OpRead && t3_req_i.credit && (!hop_valid_q || hop_ready_i);

  always_comb begin
    rsp_next = cmp_rsp_i;
    rsp_next.data_op = hop_form;
    rsp_next.credit = t3_req_i.credit;
    rsp_next.port = t3_req_i.port;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      hop_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= t3_valid_i;
      hop_valid_q <= hop_form || (hop_valid_q && !hop_ready_i);
    end
  end

  // the payload flops have no reset, which keeps their clock to output short at the ports
  always_ff @(posedge clk_i) begin
    if (t3_valid_i) begin
      rsp_q <= rsp_next;
    end
    if (hop_form) begin
      hop_q <= '{
          op: DoRdRsp,
          trk: t3_req_i.trk,
          set: t3_req_i.set,
          way: cmp_rsp_i.way,
          poison: cmp_rsp_i.line_poison,
          port: t3_req_i.port,
          src: t3_req_i.src,
          txn: t3_req_i.txn,
          addr: line_addr_of(slice_id_i, t3_req_i.set, t3_req_i.tag),
          part: t3_req_i.part,
          source: SrcRequest,
          maint: 1'b0
      };
    end
  end

  assign tp_rsp_valid_o = rsp_valid_q;
  assign tp_rsp_o = rsp_q;
  assign hop_valid_o = hop_valid_q;
  assign hop_o = hop_q;

  `DORL_ASSERT(hop_has_credit, hop_form |-> t3_req_i.credit && t3_req_i.trk < trk_id_t'(NumTrk))
  `DORL_ASSERT(hop_held, hop_valid_o && !hop_ready_i |=> hop_valid_o && $stable(hop_o))
  `DORL_ASSERT_KNOWN(rsp_valid_known, tp_rsp_valid_o)
  `DORL_ASSERT_KNOWN(rsp_known, tp_rsp_valid_o ? tp_rsp_o : '0)
  `DORL_ASSERT_KNOWN(hop_valid_known, hop_valid_o)
  `DORL_ASSERT_KNOWN(hop_known, hop_valid_o ? hop_o : '0)

endmodule
