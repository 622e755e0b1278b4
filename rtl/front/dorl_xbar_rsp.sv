`include "dorl_assert.svh"

module dorl_xbar_rsp
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumSlices-1:0][NumPorts-1:0] slice_rsp_valid_i,
    input line_rsp_t [NumSlices-1:0][NumPorts-1:0] slice_rsp_i,
    output logic [NumSlices-1:0][NumPorts-1:0] slice_rsp_ready_o,

    output logic [NumPorts-1:0] rsp_valid_o,
    output line_rsp_t [NumPorts-1:0] rsp_o,
    input logic [NumPorts-1:0] rsp_ready_i
);

  localparam int unsigned SliceIdxW = (NumSlices > 1) ? $clog2(NumSlices) : 1;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    logic [NumSlices-1:0] head_valid;
    logic [NumSlices-1:0] grant;
    logic [NumSlices-1:0] take_q;
    logic out_valid_q;
    line_rsp_t out_q;
    logic [SliceIdxW-1:0] winner;
    logic any_valid;

    // A slice holds a valid response unchanged until it is taken, so the winner is loaded into the
    // output register at once and taken from the slice in the next cycle by a register. The slice
    // still shows it in that cycle, so it is kept out of the arbitration.
    for (genvar s = 0; s < NumSlices; s++) begin : gen_slice
      assign head_valid[s] = slice_rsp_valid_i[s][p] && !take_q[s];
      assign slice_rsp_ready_o[s][p] = take_q[s];

      `DORL_ASSERT(take_matches_loaded,
                   take_q[s] |-> slice_rsp_valid_i[s][p] && (slice_rsp_i[s][p] == out_q))
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        take_q <= '0;
      end else begin
        take_q <= rsp_ready_i[p] ? grant : '0;
      end
    end

    // The ingress grants a cycle ahead and takes every response it granted,
    // so the output register never holds and needs no load enable.
    dorl_rr_arb #(
        .N(NumSlices)
    ) u_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(head_valid),
        .advance_i(rsp_ready_i[p]),
        .gnt_o(grant),
        .idx_o(winner),
        .valid_o(any_valid)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
      end else begin
        out_valid_q <= any_valid && rsp_ready_i[p];
      end
    end

    always_ff @(posedge clk_i) begin
      out_q <= slice_rsp_i[winner][p];
    end

    assign rsp_valid_o[p] = out_valid_q;
    assign rsp_o[p] = out_q;

    `DORL_ASSERT_KNOWN(out_valid_known, out_valid_q)
    `DORL_ASSERT(out_port_matches, out_valid_q |-> (32'(out_q.port) == p))
    `DORL_ASSERT(out_kind_known, out_valid_q |-> !$isunknown({out_q.kind, out_q.status, out_q.src}))
    `DORL_ASSERT(winner_matches, any_valid |-> grant[winner])
    `DORL_ASSERT(take_one, $onehot0(take_q))
    `DORL_ASSERT(take_of_loaded, take_q != '0 |-> out_valid_q)
  end

  // sampled-value history is shared between generate iterations in Verilator,
  // so this check is written once over all ports.
  `DORL_ASSERT(out_granted, (rsp_valid_o & ~$past(rsp_ready_i)) == '0)

endmodule
