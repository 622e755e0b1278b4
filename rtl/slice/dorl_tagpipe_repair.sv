`include "dorl_assert.svh"

module dorl_tagpipe_repair
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [SetW-1:0] t1_set_i,
    input logic t2_valid_i,
    input tag_code_t [1:0][NumWays-1:0] bank_rdata_i,
    output tag_code_t [NumWays-1:0] t2_row_o,

    input logic t4_we_i,
    input logic [SetW-1:0] t4_set_i,
    input logic [NumWays-1:0] t4_onehot_i,
    input tag_code_t [NumWays-1:0] t4_row_i,
    input tag_code_t t4_code_i,
    input logic t4_repair_i,
    input logic [NumWays-1:0] t4_repair_ways_i,

    input logic [NumWays-1:0] t4_report_i,
    input logic t4_ue_i,
    input logic [TagEccW-1:0] t4_syn_i,
    input err_src_e t4_source_i,
    output logic tag_err_valid_o,
    output err_evt_t tag_err_o
);

  localparam int unsigned RepairW = $clog2(RepairEntries);

  // lowest set bit, with a log-depth prefix OR in place of a borrow chain
  function automatic logic [NumWays-1:0] first_one(logic [NumWays-1:0] bits);
    logic [NumWays-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < NumWays; shift = shift * 2) begin
      below |= below << shift;
    end
    return bits & ~below;
  endfunction

  logic [RepairEntries-1:0] repair_valid_q;
  logic [RepairEntries-1:0][SetW-1:0] repair_set_q;
  logic [RepairEntries-1:0][NumWays-1:0] repair_onehot_q;
  tag_code_t [RepairEntries-1:0] repair_code_q;
  logic [RepairW-1:0] repair_ptr_q;
  logic [NumWays-1:0][RepairEntries-1:0] row_repair_q;
  logic [NumWays-1:0] row_bank0_q;
  logic [NumWays-1:0] row_bank1_q;

  // a row entry comes from its bank or from the repair table
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      t2_row_o[w] = row_bank0_q[w] ? bank_rdata_i[0][w] : '0;
      t2_row_o[w] |= row_bank1_q[w] ? bank_rdata_i[1][w] : '0;
      for (int e = 0; e < RepairEntries; e++) begin
        t2_row_o[w] |= row_repair_q[w][e] ? repair_code_q[e] : '0;
      end
    end
  end

  // repair table, kept in step with every write to its ways
  logic [RepairEntries-1:0][NumWays-1:0] repair_new;
  logic [RepairW:0] repair_count;

  always_comb begin
    logic [NumWays-1:0] left;
    left = t4_repair_i ? t4_repair_ways_i : '0;
    repair_count = '0;
    for (int k = 0; k < RepairEntries; k++) begin
      repair_new[k] = first_one(left);
      left &= ~repair_new[k];
      if (repair_new[k] != '0) begin
        repair_count = repair_count + 1'b1;
      end
    end
  end

  logic [RepairEntries-1:0][RepairW-1:0] repair_slot;
  logic [RepairEntries-1:0] repair_take;
  logic [RepairEntries-1:0][NumWays-1:0] repair_way;
  tag_code_t [RepairEntries-1:0] repair_capture;
  logic [RepairEntries-1:0] repair_follow;

  always_comb begin
    for (int e = 0; e < RepairEntries; e++) begin
      repair_slot[e] = RepairW'(e) - repair_ptr_q;
      repair_take[e] = {1'b0, repair_slot[e]} < repair_count;
      repair_way[e] = repair_new[repair_slot[e]];
      repair_capture[e] = '0;
      for (int w = 0; w < NumWays; w++) begin
        repair_capture[e] |= repair_way[e][w] ? t4_row_i[w] : '0;
      end
      repair_follow[e] = repair_valid_q[e] && t4_we_i && (repair_set_q[e] == t4_set_i)
          && ((repair_onehot_q[e] & t4_onehot_i) != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_valid_q <= '0;
      repair_set_q <= '0;
      repair_onehot_q <= '0;
      repair_ptr_q <= '0;
    end else begin
      for (int e = 0; e < RepairEntries; e++) begin
        if (repair_take[e]) begin
          repair_valid_q[e] <= 1'b1;
          repair_set_q[e] <= t4_set_i;
          repair_onehot_q[e] <= repair_way[e];
        end
      end
      repair_ptr_q <= repair_ptr_q + RepairW'(repair_count);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < RepairEntries; e++) begin
      if (repair_take[e]) begin
        repair_code_q[e] <= repair_capture[e];
      end else if (repair_follow[e]) begin
        repair_code_q[e] <= t4_code_i;
      end
    end
  end

  // each way's T2 source is decoded at T1 to keep the repair compare and its fanout off the
  // T2 path, and an entry taken in that cycle is matched by its new set and way
  logic repair_new_here;
  logic [RepairEntries-1:0] repair_here;
  logic [NumWays-1:0][RepairEntries-1:0] row_repair;
  logic [NumWays-1:0] row_repaired;

  assign repair_new_here = t4_set_i == t1_set_i;

  always_comb begin
    for (int e = 0; e < RepairEntries; e++) begin
      repair_here[e] = repair_take[e] ? repair_new_here
          : repair_valid_q[e] && (repair_set_q[e] == t1_set_i);
    end
    for (int w = 0; w < NumWays; w++) begin
      for (int e = 0; e < RepairEntries; e++) begin
        row_repair[w][e] = repair_here[e]
            && (repair_take[e] ? repair_way[e][w] : repair_onehot_q[e][w]);
      end
      row_repaired[w] = row_repair[w] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_repair_q <= '0;
      row_bank0_q  <= '0;
      row_bank1_q  <= '0;
    end else begin
      row_repair_q <= row_repair;
      row_bank0_q  <= ~row_repaired & {NumWays{!t1_set_i[0]}};
      row_bank1_q  <= ~row_repaired & {NumWays{t1_set_i[0]}};
    end
  end

  // tag error report
  logic [WayW-1:0] t4_way;

  always_comb begin
    t4_way = '0;
    for (int w = 0; w < NumWays; w++) begin
      t4_way |= t4_report_i[w] ? WayW'(w) : '0;
    end
  end

  always_comb begin
    tag_err_o = '0;
    tag_err_o.cls = t4_ue_i ? ErrTagUe : ErrTagCe;
    tag_err_o.set = t4_set_i;
    tag_err_o.way = t4_way;
    tag_err_o.syn.s1 = 9'(t4_syn_i);
    tag_err_o.source = t4_source_i;
  end

  assign tag_err_valid_o = t4_repair_i;

`ifdef DORL_ASSERT_ON
  logic row_single;

  always_comb begin
    row_single = 1'b1;
    for (int w = 0; w < NumWays; w++) begin
      row_single &= $onehot({row_repair_q[w], row_bank0_q[w], row_bank1_q[w]});
    end
  end

  logic [RepairEntries-1:0] repair_same;

  always_comb begin
    repair_same = '0;
    for (int i = 0; i < RepairEntries; i++) begin
      for (int j = i + 1; j < RepairEntries; j++) begin
        if (repair_valid_q[i] && repair_valid_q[j] && repair_set_q[i] == repair_set_q[j]
            && (repair_onehot_q[i] & repair_onehot_q[j]) != '0) begin
          repair_same[i] = 1'b1;
        end
      end
    end
  end
`endif

  `DORL_ASSERT(repair_unique, repair_same == '0)
  `DORL_ASSERT(row_one_source, t2_valid_i |-> row_single)
  `DORL_ASSERT_KNOWN(tag_err_known, tag_err_valid_o)

endmodule
