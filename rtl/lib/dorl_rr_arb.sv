`include "dorl_assert.svh"

module dorl_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [N-1:0] req_i,
    input logic advance_i,
    output logic [N-1:0] gnt_o,
    output logic [IdxW-1:0] idx_o,
    output logic valid_o
);

  // bit i set when any bit at or below i is set, in log2(N) steps
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] bits);
    logic [N-1:0] acc;
    acc = bits;
    for (int step = 1; step < N; step = step * 2) begin
      acc = acc | (acc << step);
    end
    return acc;
  endfunction

  function automatic logic [N-1:0] shift_up(logic [N-1:0] bits);
    logic [N-1:0] moved;
    moved = '0;
    for (int i = 1; i < N; i++) begin
      moved[i] = bits[i-1];
    end
    return moved;
  endfunction

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] below_masked;
  logic [N-1:0] below_any;
  logic use_masked;

  // lowest requester at or above the pointer, else the lowest overall
  assign masked_req = req_i & mask_q;
  assign below_masked = prefix_or(masked_req);
  assign below_any = prefix_or(req_i);
  assign use_masked = below_masked[N-1];
  assign gnt_o = use_masked ? (masked_req & ~shift_up(
      below_masked
  )) : (req_i & ~shift_up(
      below_any
  ));
  assign valid_o = below_any[N-1];

  always_comb begin
    idx_o = '0;
    for (int i = 0; i < N; i++) begin
      idx_o = idx_o | (gnt_o[i] ? IdxW'(i) : '0);
    end
  end

  // After a grant the pointer moves just past the winner. Every bit above the lowest request
  // of the chosen vector is also above the winner, so the mask comes from the same prefix.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      mask_q <= use_masked ? shift_up(below_masked) : shift_up(below_any);
    end
  end

  `DORL_ASSERT(gnt_onehot, $onehot0(gnt_o))
  `DORL_ASSERT(gnt_is_req, (gnt_o & ~req_i) == '0)
  `DORL_ASSERT(gnt_when_req, valid_o |-> gnt_o != '0)

endmodule
