`include "dorl_assert.svh"

module dorl_tagpipe_scan
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,
    input maint_cmd_t maint_cmd_i,

    input logic t1_valid_i,
    input logic [SetW-1:0] t1_set_i,
    input logic t2_valid_i,
    input line_op_e t2_op_i,
    input maint_scope_e t2_scope_i,
    input tag_entry_t [NumWays-1:0] t2_entries_i,
    output logic [NumWays-1:0] t3_scan_ways_o
);

  localparam int unsigned LowW = SetW + InterleaveW;

  // a scan takes its op, scope and set from the request
  logic [$bits(maint_op_e)+$bits(maint_scope_e)+SliceW+SetW-1:0] unused_cmd;
  assign unused_cmd = {maint_cmd_i.op, maint_cmd_i.scope, maint_cmd_i.slice, maint_cmd_i.set};

  logic t2_first_low_q;
  logic t2_last_low_q;

  // A line whose tag equals the tag of a range end has that end's interleave bits in this set,
  // so the bits below the tag are compared once per end at T1.
  logic [LowW-1:0] first_here;
  logic [LowW-1:0] last_here;

  assign first_here = LowW'(line_addr_of(slice_id_i, t1_set_i, tag_of(maint_cmd_i.first)));
  assign last_here  = LowW'(line_addr_of(slice_id_i, t1_set_i, tag_of(maint_cmd_i.last)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_first_low_q <= 1'b0;
      t2_last_low_q  <= 1'b0;
    end else if (t1_valid_i) begin
      t2_first_low_q <= first_here >= maint_cmd_i.first[LowW-1:0];
      t2_last_low_q  <= last_here <= maint_cmd_i.last[LowW-1:0];
    end
  end

  // ways that a set scan hands back
  logic [NumWays-1:0] t2_scan_ways;
  logic scan_named;
  logic scan_clears;

  assign scan_named  = t2_op_i != OpRead && t2_scope_i == ScopeSetWay;
  assign scan_clears = t2_op_i == OpCleanInv || t2_op_i == OpInv;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      logic valid;
      logic dead;
      logic in_range;
      valid = t2_entries_i[w].state == TagValid;
      dead = t2_entries_i[w].state == TagRetired || t2_entries_i[w].state == TagLost;
      in_range = ({t2_entries_i[w].tag, t2_first_low_q} >= {tag_of(maint_cmd_i.first), 1'b1}) &&
          ({t2_entries_i[w].tag, 1'b1} <= {tag_of(maint_cmd_i.last), t2_last_low_q});
      if (scan_named) begin
        t2_scan_ways[w] = (maint_cmd_i.way == WayW'(w)) && (valid || (scan_clears && dead));
      end else if (t2_op_i == OpRead) begin
        t2_scan_ways[w] = valid;
      end else if (t2_op_i != OpClean && !scan_clears) begin
        t2_scan_ways[w] = 1'b0;
      end else if (t2_scope_i == ScopeRange) begin
        t2_scan_ways[w] = valid && in_range;
      end else if (t2_scope_i == ScopePart) begin
        t2_scan_ways[w] = valid && (t2_entries_i[w].owner == maint_cmd_i.part);
      end else begin
        t2_scan_ways[w] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_scan_ways_o <= '0;
    end else if (t2_valid_i) begin
      t3_scan_ways_o <= t2_scan_ways;
    end
  end

  `DORL_ASSERT_KNOWN(scan_ways_known, t3_scan_ways_o)

endmodule
