`include "dorl_assert.svh"

module dorl_trk_arb #(
    parameter int unsigned N = 48,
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

  function automatic logic [N-1:0] first_of(logic [N-1:0] bits);
    return bits & ~(prefix_or(bits) << 1);
  endfunction

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] first_masked;
  logic [N-1:0] first_any;

  // lowest requester at or above the pointer, else the lowest overall
  assign masked_req = req_i & mask_q;
  assign first_masked = first_of(masked_req);
  assign first_any = first_of(req_i);
  assign gnt_o = (|masked_req) ? first_masked : first_any;
  assign valid_o = |req_i;

  always_comb begin
    idx_o = '0;
    for (int i = 0; i < N; i++) begin
      idx_o = idx_o | (gnt_o[i] ? IdxW'(i) : '0);
    end
  end

  // after a grant the pointer moves just past the winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      mask_q <= ~prefix_or(gnt_o);
    end
  end

  `DORL_ASSERT(gnt_onehot, $onehot0(gnt_o))
  `DORL_ASSERT(gnt_is_req, (gnt_o & ~req_i) == '0)
  `DORL_ASSERT(gnt_when_req, valid_o |-> gnt_o != '0)

endmodule
