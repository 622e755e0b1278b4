`include "dorl_assert.svh"

module dorl_trk_pick #(
    parameter int unsigned N = 48,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [N-1:0] want_i,
    input logic [N-1:0] cand_i,
    input logic move_i,

    output logic valid_o,
    output logic [N-1:0] gnt_o,
    output logic [IdxW-1:0] idx_o,
    output logic [N-1:0] take_o,
    output logic [N-1:0] moved_o,
    output logic full_o
);

  logic held_q;
  logic [N-1:0] gnt_q;
  logic [IdxW-1:0] idx_q;
  logic still;
  logic load;
  logic [N-1:0] arb_req;
  logic [N-1:0] arb_gnt;
  logic [IdxW-1:0] arb_idx;
  logic arb_any;
  logic [N-1:0] moved;
  logic [N-1:0] take_q;

  // the held tracker must still want the channel when it moves on
  assign still = |(gnt_q & want_i);
  assign valid_o = held_q && still;
  assign load = !held_q || !still || move_i;
  // A tracker hears of its take a cycle after the move and still wants the channel in that
  // cycle, so it is kept out of the choice until then.
  assign arb_req = cand_i & ~(held_q ? gnt_q : '0) & ~take_q;

  dorl_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(arb_req),
      .advance_i(load),
      .gnt_o(arb_gnt),
      .idx_o(arb_idx),
      .valid_o(arb_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      gnt_q  <= '0;
      idx_q  <= '0;
    end else if (load) begin
      held_q <= arb_any;
      gnt_q  <= arb_gnt;
      idx_q  <= arb_idx;
    end
  end

  assign gnt_o   = gnt_q;
  assign idx_o   = idx_q;
  assign moved   = (valid_o && move_i) ? gnt_q : '0;
  assign moved_o = moved;
  assign full_o  = held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      take_q <= '0;
    end else begin
      take_q <= moved;
    end
  end

  assign take_o = take_q;

  `DORL_ASSERT(pick_onehot, held_q |-> $onehot(gnt_q))
  `DORL_ASSERT(pick_index, held_q |-> gnt_q[idx_q])
  `DORL_ASSERT(move_is_wanted, (moved & ~want_i) == '0)
  `DORL_ASSERT(cand_wants, (cand_i & ~want_i) == '0)

endmodule
