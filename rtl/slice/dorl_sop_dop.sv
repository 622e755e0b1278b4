`include "dorl_assert.svh"

module dorl_sop_dop
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,

    input logic row_load_i,
    input tag_entry_t [NumWays-1:0] scan_row_i,
    output logic [NumWays-1:0][TagW-1:0] row_tag_o,
    output logic [NumWays-1:0] row_poison_o,

    input logic [NumSop-1:0] want_i,
    input logic [NumSop-1:0] scrub_i,
    input logic [NumSop-1:0] keep_i,
    input step_kind_e [NumSop-1:0] kind_i,
    input logic [NumSop-1:0][SetW-1:0] set_i,
    input logic [NumSop-1:0][WayW-1:0] way_i,
    input logic [NumSop-1:0][NumWays-1:0] ways_i,
    input logic [NumSop-1:0][TagW-1:0] tag_i,
    input logic [NumSop-1:0][PartW-1:0] part_i,
    input logic [NumSop-1:0] poison_i,
    output logic [NumSop-1:0] pick_o,

    output logic sop_dop_valid_o,
    output data_op_t sop_dop_o,
    input logic sop_dop_ready_i
);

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

  logic [NumWays-1:0][TagW-1:0] row_tag_q;
  logic [NumWays-1:0] row_poison_q;
  logic load;
  logic dop_empty_q;
  data_op_t dop_next;

  // tags and poison bits of the scrub step's set, from its scan result
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_tag_q <= '0;
      row_poison_q <= '0;
    end else if (row_load_i) begin
      for (int w = 0; w < NumWays; w++) begin
        row_tag_q[w] <= scan_row_i[w].tag;
        row_poison_q[w] <= scan_row_i[w].poison;
      end
    end
  end

  assign row_tag_o = row_tag_q;
  assign row_poison_o = row_poison_q;

  // The op is registered whole, because a scrub slot moves on to its next way as soon as a read
  // is picked. A victim read of maintenance is marked so that evict reports its write, and the
  // read of a line that a clean keeps writes its corrected words back.
  assign load = dop_empty_q || sop_dop_ready_i;
  assign pick_o = load ? first_slot(want_i) : '0;

  // Every slot forms its op in parallel and the pick selects one, to keep the way search of a
  // scrub slot off the pick.
  always_comb begin
    dop_next = '0;
    for (int slot = 0; slot < NumSop; slot++) begin
      logic [NumWays-1:0] scrub_way;
      data_op_t op;

      scrub_way = first_way(ways_i[slot]);
      op = '0;
      op.trk = trk_id_t'(SopTrkBase + slot);
      op.set = set_i[slot];
      op.part = part_i[slot];
      op.source = scrub_i[slot] ? SrcScrub : SrcMaint;
      op.maint = kind_i[slot] == StepMaint;
      if (scrub_i[slot]) begin
        op.op = DoRdScrub;
        op.way = way_index(scrub_way);
        op.poison = |(row_poison_q & scrub_way);
        op.addr = line_addr_of(slice_id_i, set_i[slot], row_tag_q[way_index(scrub_way)]);
      end else begin
        op.op = keep_i[slot] ? DoRdKeep : DoRdVictim;
        op.way = way_i[slot];
        op.poison = poison_i[slot];
        op.addr = line_addr_of(slice_id_i, set_i[slot], tag_i[slot]);
      end
      dop_next |= {$bits(data_op_t) {pick_o[slot]}} & op;
    end
  end

  // the load uses an inverted copy of the valid, so that the port flop drives only the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sop_dop_valid_o <= 1'b0;
      dop_empty_q <= 1'b1;
      sop_dop_o <= '0;
    end else if (load) begin
      sop_dop_valid_o <= want_i != '0;
      dop_empty_q <= want_i == '0;
      if (want_i != '0) begin
        sop_dop_o <= dop_next;
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^scan_row_i;

  `DORL_ASSERT(pick_one, $onehot0(pick_o))
  `DORL_ASSERT(pick_wanted, (pick_o & ~want_i) == '0)
  `DORL_ASSERT(dop_stable, sop_dop_valid_o && !sop_dop_ready_i |=> sop_dop_valid_o && $stable
                           (sop_dop_o))
  `DORL_ASSERT(dop_empty_copy, dop_empty_q == !sop_dop_valid_o)
  `DORL_ASSERT_KNOWN(dop_valid_known, sop_dop_valid_o)

endmodule
