`include "dorl_assert.svh"

module dorl_hash
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0] req_valid_i,
    input line_req_t [NumPorts-1:0] req_i,
    output logic [NumPorts-1:0] req_ready_o,

    output logic [NumPorts-1:0] rsp_valid_o,
    output line_rsp_t [NumPorts-1:0] rsp_o,
    input logic [NumPorts-1:0] rsp_ready_i,

    output logic [NumSlices-1:0] slice_req_valid_o,
    output line_req_t [NumSlices-1:0] slice_req_o,
    input logic [NumSlices-1:0][NumPorts-1:0] slice_acc_trk_i,
    input logic [NumSlices-1:0][NumPorts-1:0] slice_acc_rsp_i,

    input logic [NumSlices-1:0][NumPorts-1:0] slice_rsp_valid_i,
    input line_rsp_t [NumSlices-1:0][NumPorts-1:0] slice_rsp_i,
    output logic [NumSlices-1:0][NumPorts-1:0] slice_rsp_ready_o,

    output logic [NumPorts-1:0] refused_o,
    output logic [NumPorts-1:0][SliceW-1:0] refused_slice_o
);

  logic [NumPorts-1:0] refused_q;
  logic [NumPorts-1:0][SliceW-1:0] refused_slice_q;

  dorl_xbar_req u_xbar_req (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid_i),
      .req_i(req_i),
      .req_ready_o(req_ready_o),
      .slice_req_valid_o(slice_req_valid_o),
      .slice_req_o(slice_req_o),
      .slice_acc_trk_i(slice_acc_trk_i),
      .slice_acc_rsp_i(slice_acc_rsp_i)
  );

  dorl_xbar_rsp u_xbar_rsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_rsp_valid_i(slice_rsp_valid_i),
      .slice_rsp_i(slice_rsp_i),
      .slice_rsp_ready_o(slice_rsp_ready_o),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o(rsp_o),
      .rsp_ready_i(rsp_ready_i)
  );

  // A slice refuses only a resend that finds no reservation. That is a link error of the slice,
  // logged as the ingress takes the completion, which it does in every cycle in which the
  // response crossbar presents one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
      refused_slice_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        refused_q[p] <= rsp_valid_o[p] && (rsp_o[p].kind == RspComp) &&
            (rsp_o[p].status == StsRefused);
        refused_slice_q[p] <= rsp_o[p].slice;
      end
    end
  end

  assign refused_o = refused_q;
  assign refused_slice_o = refused_slice_q;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    `DORL_ASSERT(refusal_is_completion,
                 rsp_valid_o[p] && rsp_o[p].status == StsRefused |-> rsp_o[p].kind == RspComp)
    `DORL_ASSERT(req_held, req_valid_i[p] && !req_ready_o[p] |=> req_valid_i[p])
    `DORL_ASSERT(req_from_port, req_valid_i[p] |-> (32'(req_i[p].port) == p))
    `DORL_ASSERT_KNOWN(req_valid_known, req_valid_i[p])
    `DORL_ASSERT_KNOWN(rsp_ready_known, rsp_ready_i[p])
  end


endmodule
