`include "dorl_assert.svh"

module dorl_trk_pick #(
    parameter int unsigned N = 48,
    parameter int unsigned Levels = 1,
    parameter bit OutValid = 1'b1,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [N-1:0] want_i,
    input logic [Levels-1:0][N-1:0] cand_i,
    input logic ready_i,

    output logic valid_o,
    output logic move_o,
    output logic out_valid_o,
    output logic [N-1:0] gnt_o,
    output logic [IdxW-1:0] idx_o,
    output logic [N-1:0] take_o,
    output logic [N-1:0] moved_o,
    output logic full_o,
    output logic load_o,
    output logic [IdxW-1:0] next_idx_o
);

  logic held_q;
  logic [N-1:0] gnt_q;
  logic [IdxW-1:0] idx_q;
  logic still;
  logic load;
  logic out_load;
  logic move;
  logic [Levels-1:0][N-1:0] arb_req;
  logic [Levels-1:0][N-1:0] arb_gnt;
  logic [Levels-1:0][IdxW-1:0] arb_idx;
  logic [Levels-1:0] arb_any;
  logic [Levels-1:0] arb_sel;
  logic [Levels-1:0] arb_above;
  logic [N-1:0] next_gnt;
  logic [IdxW-1:0] next_idx;
  logic next_any;
  logic [N-1:0] moved;
  logic [N-1:0] take_q;

  // the held tracker must still want the channel when it moves on
  assign still = |(gnt_q & want_i);
  assign valid_o = held_q && still;
  assign move = valid_o && out_load;
  assign load = !held_q || !still || out_load;

  // output register valid, which the channel's own output register follows
  if (OutValid) begin : g_out
    logic out_valid_q;

    assign out_load = !out_valid_q || ready_i;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
      end else if (out_load) begin
        out_valid_q <= move;
      end
    end

    assign out_valid_o = out_valid_q;
  end else begin : g_no_out
    assign out_load = ready_i;
    assign out_valid_o = 1'b0;
  end

  // A tracker hears of its take a cycle after the move and still wants the channel in that
  // cycle, so it is kept out of the choice until then.
  for (genvar l = 0; l < Levels; l++) begin : g_level
    assign arb_req[l] = cand_i[l] & ~(held_q ? gnt_q : '0) & ~take_q;

    dorl_rr_arb #(
        .N(N)
    ) u_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(arb_req[l]),
        .advance_i(load && !arb_above[l]),
        .gnt_o(arb_gnt[l]),
        .idx_o(arb_idx[l]),
        .valid_o(arb_any[l])
    );
  end

  // Each level has its own arbiter and the lowest level with a candidate wins. The levels are
  // chosen after arbitration to keep the level test off the arbiter input, and a level's
  // pointer stays put while a level above it wins.
  always_comb begin
    logic found;
    found = 1'b0;
    next_gnt = '0;
    next_idx = '0;
    for (int l = 0; l < Levels; l++) begin
      arb_above[l] = found;
      arb_sel[l] = arb_any[l] && !found;
      if (arb_sel[l]) begin
        next_gnt = arb_gnt[l];
        next_idx = arb_idx[l];
      end
      found = found || arb_any[l];
    end
    next_any = found;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      gnt_q  <= '0;
      idx_q  <= '0;
    end else if (load) begin
      held_q <= next_any;
      gnt_q  <= next_gnt;
      idx_q  <= next_idx;
    end
  end

  assign gnt_o = gnt_q;
  assign idx_o = idx_q;
  assign move_o = move;
  assign moved = move ? gnt_q : '0;
  assign moved_o = moved;
  assign full_o = held_q;
  assign load_o = load;
  assign next_idx_o = next_idx;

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
  `DORL_ASSERT(cand_wants, (cand_i & {Levels{~want_i}}) == '0)

endmodule
