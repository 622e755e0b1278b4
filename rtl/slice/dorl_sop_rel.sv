`include "dorl_assert.svh"

module dorl_sop_rel
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,
    input logic maint_start_i,
    input maint_cmd_t maint_cmd_i,

    input logic [NumSop-1:0] want_i,
    input logic [NumSop-1:0][SetW-1:0] set_i,
    input logic [NumSop-1:0][TagW-1:0] tag_i,
    output logic [NumSop-1:0] pick_o,

    output logic mrange_valid_o,
    output line_addr_t mrange_first_o,
    output line_addr_t mrange_last_o
);

  localparam int unsigned ReleaseGap = 1;
  localparam int unsigned ReleaseGapW = $clog2(ReleaseGap + 1);

  function automatic logic [NumSop-1:0] first_slot(logic [NumSop-1:0] slots);
    logic [NumSop-1:0] pick;
    pick = '0;
    for (int s = NumSop - 1; s >= 0; s--) begin
      if (slots[s]) begin
        pick = '0;
        pick[s] = 1'b1;
      end
    end
    return pick;
  endfunction

  logic range_start;
  logic range_release;
  logic range_pend_q;
  logic release_open;
  logic [ReleaseGapW-1:0] release_gap_q;
  logic release_idle_q;
  line_addr_t release_first_q;
  line_addr_t release_last_q;

  // Marker releases, the whole range of a range invalidate at its start. evict compares every
  // marker at once and finishes a release in two cycles, so releases go every other cycle.
  assign range_start = maint_start_i && (maint_cmd_i.scope == ScopeRange)
      && (maint_cmd_i.op == MaintInv);
  assign release_open = release_gap_q == '0;
  assign range_release = release_open && (range_pend_q || range_start);
  assign pick_o = (release_open && !range_release) ? first_slot(want_i) : '0;

  // The valid leaves the block from a copy held inverted, which synthesis does not merge with the
  // gap counter, so that the port flop drives only the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_pend_q <= 1'b0;
      release_gap_q <= '0;
      release_idle_q <= 1'b1;
      release_first_q <= '0;
      release_last_q <= '0;
    end else begin
      range_pend_q   <= (range_pend_q || range_start) && !range_release;
      release_idle_q <= !(range_release || (pick_o != '0));
      if (range_release || (pick_o != '0)) begin
        release_gap_q <= ReleaseGapW'(ReleaseGap);
      end else if (!release_open) begin
        release_gap_q <= release_gap_q - 1'b1;
      end

      // the command is held until the operation is done
      if (range_release) begin
        release_first_q <= maint_cmd_i.first;
        release_last_q  <= maint_cmd_i.last;
      end
      for (int s = 0; s < NumSop; s++) begin
        if (pick_o[s]) begin
          release_first_q <= line_addr_of(slice_id_i, set_i[s], tag_i[s]);
          release_last_q  <= line_addr_of(slice_id_i, set_i[s], tag_i[s]);
        end
      end
    end
  end

  assign mrange_valid_o = !release_idle_q;
  assign mrange_first_o = release_first_q;
  assign mrange_last_o  = release_last_q;

  logic unused_fields;
  assign unused_fields = ^{maint_cmd_i.part, maint_cmd_i.slice, maint_cmd_i.set, maint_cmd_i.way};

  `DORL_ASSERT(pick_one, $onehot0(pick_o))
  `DORL_ASSERT(pick_wanted, (pick_o & ~want_i) == '0)
  `DORL_ASSERT(release_spaced, mrange_valid_o |=> !mrange_valid_o [* ReleaseGap])
  `DORL_ASSERT_KNOWN(mrange_valid_known, mrange_valid_o)

endmodule
