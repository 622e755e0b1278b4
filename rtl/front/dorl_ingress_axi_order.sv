`include "dorl_assert.svh"

module dorl_ingress_axi_order
  import dorl_pkg::*;
#(
    parameter int unsigned Entries = 32,
    localparam int unsigned IdxW = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic alloc_valid_i,
    input logic [IdxW-1:0] alloc_idx_i,
    input logic [SubIdW-1:0] alloc_id_i,

    input logic retire_valid_i,
    input logic [IdxW-1:0] retire_idx_i,

    output logic [Entries-1:0] live_o,
    output logic [Entries-1:0] head_o,
    output logic [Entries-1:0][SubIdW-1:0] id_o
);

  logic [Entries-1:0] live_q;
  logic [Entries-1:0] head_q;
  logic [Entries-1:0] tail_q;
  logic [Entries-1:0][IdxW-1:0] next_q;
  logic [Entries-1:0][SubIdW-1:0] id_q;

  logic [Entries-1:0] retire_hot;
  logic [Entries-1:0] tail_match;
  logic [Entries-1:0] link;

  always_comb begin
    retire_hot = '0;
    if (retire_valid_i) begin
      retire_hot[retire_idx_i] = 1'b1;
    end
  end

  // youngest entry of the new id
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      tail_match[e] = live_q[e] && tail_q[e] && (id_q[e] == alloc_id_i);
    end
  end

  // A tail that leaves in the allocation cycle is not linked. The new entry
  // then becomes the head of its id at once.
  assign link = alloc_valid_i ? (tail_match & ~retire_hot) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      next_q <= '0;
      id_q   <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (link[e]) begin
          tail_q[e] <= 1'b0;
          next_q[e] <= alloc_idx_i;
        end
      end

      if (retire_valid_i) begin
        live_q[retire_idx_i] <= 1'b0;
        head_q[retire_idx_i] <= 1'b0;
        if (!tail_q[retire_idx_i]) begin
          head_q[next_q[retire_idx_i]] <= 1'b1;
        end
      end

      if (alloc_valid_i) begin
        live_q[alloc_idx_i] <= 1'b1;
        tail_q[alloc_idx_i] <= 1'b1;
        head_q[alloc_idx_i] <= !(|link);
        id_q[alloc_idx_i]   <= alloc_id_i;
      end
    end
  end

  assign live_o = live_q;
  assign head_o = head_q & live_q;
  assign id_o   = id_q;

  `DORL_ASSERT(alloc_free, alloc_valid_i |-> !live_q[alloc_idx_i])
  `DORL_ASSERT(retire_head, retire_valid_i |-> live_q[retire_idx_i] && head_q[retire_idx_i])
  `DORL_ASSERT(one_tail_per_id, alloc_valid_i |-> $onehot0(tail_match))
  `DORL_ASSERT(head_is_live, (head_q & ~live_q) == '0)
  `DORL_ASSERT(
      successor_live,
      retire_valid_i && !tail_q[retire_idx_i] |-> live_q[next_q[retire_idx_i]] && (id_q[next_q[retire_idx_i]] == id_q[retire_idx_i]))
  `DORL_ASSERT_KNOWN(alloc_known, alloc_valid_i)
  `DORL_ASSERT_KNOWN(retire_known, retire_valid_i)

endmodule
