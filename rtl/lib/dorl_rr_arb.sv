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

  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick;

  assign masked_req = req_i & mask_q;

  // lowest requester at or above the pointer, else the lowest overall
  always_comb begin
    pick = '0;
    idx_o = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (req_i[i]) begin
        pick = '0;
        pick[i] = 1'b1;
        idx_o = IdxW'(i);
      end
    end
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) begin
        pick = '0;
        pick[i] = 1'b1;
        idx_o = IdxW'(i);
      end
    end
  end

  assign gnt_o = pick;
  assign valid_o = |req_i;

  // after a grant the pointer moves just past the winner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && valid_o) begin
      for (int i = 0; i < N; i++) begin
        mask_q[i] <= (i > int'(idx_o));
      end
    end
  end

  `DORL_ASSERT(gnt_onehot, $onehot0(gnt_o))
  `DORL_ASSERT(gnt_is_req, (gnt_o & ~req_i) == '0)

endmodule
