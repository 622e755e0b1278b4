`include "dorl_assert.svh"

module dorl_evict_mark
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic insert_valid_i,
    input line_addr_t insert_addr_i,

    input logic mrel_valid_i,
    input line_addr_t mrel_i,

    input logic mrange_valid_i,
    input line_addr_t mrange_first_i,
    input line_addr_t mrange_last_i,

    input logic overflow_clear_i,

    input line_addr_t lchk_addr_i,
    output logic lchk_changing_o,
    output logic lchk_marked_o,

    output logic [31:0] marker_count_o,
    output logic marker_overflow_o
);

  localparam int unsigned MarkerW = $clog2(MarkerEntries);

  // releases
  logic mrel_valid_q;
  line_addr_t mrel_q;
  logic range_valid_q;
  line_addr_t range_first_q;
  line_addr_t range_last_q;
  logic [MarkerEntries-1:0] range_mask_q;
  logic [MarkerEntries-1:0] mk_rel_match;
  logic [MarkerEntries-1:0] range_clear;

  // table
  logic [MarkerEntries-1:0] mk_valid_q;
  line_addr_t mk_addr_q[MarkerEntries];
  logic overflow_q;
  logic [MarkerEntries-1:0] mk_kept;
  logic [MarkerEntries-1:0] mk_left;
  logic mk_has_free;
  logic [MarkerW-1:0] mk_free_idx;
  logic mk_fill;
  logic mk_overflow;
  logic [MarkerW:0] mk_count;

  // line check
  logic [MarkerEntries-1:0] lchk_match;
  logic lchk_marked_q;

  // Releases are registered and compared with every marker in the next cycle. The line check
  // has its own comparators, so the late check address never reaches the table update.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrel_valid_q  <= 1'b0;
      range_valid_q <= 1'b0;
      range_mask_q  <= '0;
    end else begin
      mrel_valid_q  <= mrel_valid_i;
      range_valid_q <= mrange_valid_i;
      if (mrange_valid_i) begin
        range_mask_q <= mk_left;
      end
    end
  end

  // the range bounds load in every cycle, because dorl_sop selects them through logic
  always_ff @(posedge clk_i) begin
    mrel_q <= mrel_i;
    range_first_q <= mrange_first_i;
    range_last_q <= mrange_last_i;
  end

  // A range covers the markers held at its event. One written in that cycle takes a slot that
  // is outside the mask, so it is kept.
  always_comb begin
    for (int i = 0; i < MarkerEntries; i++) begin
      mk_rel_match[i] = mrel_valid_q && mk_valid_q[i] && (mk_addr_q[i] == mrel_q);
      range_clear[i] = range_valid_q && range_mask_q[i] && (mk_addr_q[i] >= range_first_q)
          && (mk_addr_q[i] <= range_last_q);
    end
  end

  // free slot, where a slot cleared by a range is reused only from the next cycle
  always_comb begin
    mk_free_idx = '0;
    mk_kept = mk_valid_q & ~mk_rel_match;
    mk_has_free = !(&mk_kept);
    for (int i = MarkerEntries - 1; i >= 0; i--) begin
      if (!mk_kept[i]) begin
        mk_free_idx = MarkerW'(i);
      end
    end
  end

  assign mk_left = mk_kept & ~range_clear;
  assign mk_fill = insert_valid_i && mk_has_free;
  assign mk_overflow = insert_valid_i && !mk_has_free;

  // A failure that finds the table full sets the overflow flag, which only a register write
  // clears. The failure wins over a clear in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mk_valid_q <= '0;
      overflow_q <= 1'b0;
    end else begin
      mk_valid_q <= mk_left;
      if (mk_fill) begin
        mk_valid_q[mk_free_idx] <= 1'b1;
      end
      if (mk_overflow) begin
        overflow_q <= 1'b1;
      end else if (overflow_clear_i) begin
        overflow_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mk_fill) begin
      mk_addr_q[mk_free_idx] <= insert_addr_i;
    end
  end

  always_comb begin
    mk_count = '0;
    for (int i = 0; i < MarkerEntries; i++) begin
      mk_count = mk_count + (MarkerW + 1)'(mk_valid_q[i]);
    end
  end

  assign marker_count_o = 32'(mk_count);
  assign marker_overflow_o = overflow_q;

  // line check, answered in the next cycle
  always_comb begin
    for (int i = 0; i < MarkerEntries; i++) begin
      lchk_match[i] = mk_valid_q[i] && (mk_addr_q[i] == lchk_addr_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lchk_marked_q <= 1'b0;
    end else begin
      lchk_marked_q <= overflow_q || (|lchk_match);
    end
  end

  assign lchk_marked_o = lchk_marked_q;
  assign lchk_changing_o = mrel_valid_i || mrel_valid_q || mrange_valid_i || range_valid_q
      || insert_valid_i;

  `DORL_ASSERT_KNOWN(insert_valid_known, insert_valid_i)
  `DORL_ASSERT_KNOWN(mrel_valid_known, mrel_valid_i)
  `DORL_ASSERT_KNOWN(mrange_valid_known, mrange_valid_i)
  `DORL_ASSERT_KNOWN(overflow_clear_known, overflow_clear_i)
  `DORL_ASSERT(marker_count_in_range, 32'(mk_count) <= MarkerEntries)
  `DORL_ASSERT(range_mask_held, range_valid_q |-> (range_mask_q & ~mk_valid_q) == '0)
  `DORL_ASSERT(range_cleared, range_valid_q |=> (mk_valid_q & $past(range_clear & mk_kept)) == '0)
  `DORL_ASSERT(overflow_when_full, $rose(overflow_q) |-> $past(insert_valid_i && (&mk_kept)))
  `DORL_ASSERT(overflow_falls_on_clear, $fell(overflow_q) |-> $past(overflow_clear_i))
  `DORL_ASSERT(overflow_set_on_failure, mk_overflow |=> overflow_q)
  `DORL_ASSERT(overflow_cleared, overflow_clear_i && !mk_overflow |=> !overflow_q)

endmodule
