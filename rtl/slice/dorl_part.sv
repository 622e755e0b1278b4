`include "dorl_assert.svh"

module dorl_part
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic part_wr_valid_i,
    input part_wr_t part_wr_i,

    input logic [PartW-1:0] t1_part_i,
    input logic [SetW-1:0] t2_set_i,
    input logic [PartW-1:0] t2_part_i,
    input busy_way_t [NumTrk-1:0] busy_i,
    input logic [PartW-1:0] t3_part_i,
    input tag_entry_t [NumWays-1:0] t3_entries_i,
    input logic [NumWays-1:0][RripW-1:0] t3_rrip_i,
    output logic t3_victim_found_o,
    output logic [NumWays-1:0] t3_victim_onehot_o,
    output logic t3_victim_blocked_o,
    output logic [NumWays-1:0][RripW-1:0] t3_rrip_aged_o,

    input logic occ_inc_valid_i,
    input logic [PartW-1:0] occ_inc_part_i,
    input logic occ_dec_valid_i,
    input logic [PartW-1:0] occ_dec_part_i,
    input logic [NumWays-1:0] occ_dec_onehot_i,

    input logic occ_rd_valid_i,
    input logic [PartW-1:0] occ_rd_part_i,
    output logic [CapW-1:0] occ_rd_data_o
);

  localparam int unsigned LineCount = NumSets * NumWays;
  localparam int unsigned DiffW = CapW + 1;
  localparam int unsigned NumLevels = 1 << RripW;

  typedef logic signed [1:0] step_t;
  typedef logic signed [3:0] fwd_t;
  typedef logic signed [DiffW-1:0] diff_t;

  logic [NumParts-1:0][NumWays-1:0] mask_q;
  logic [NumParts-1:0][CapW-1:0] limit_q;
  logic [NumParts-1:0][CapW-1:0] occ_q;

  logic inc_q;
  logic [PartW-1:0] inc_part_q;
  logic dec_q;
  logic [PartW-1:0] dec_part_q;

  logic [CapW-1:0] occ_rd_q;

  diff_t diff_t2_q;
  step_t step_t2_q;
  logic [NumWays-1:0] mask_t2_q;

  logic [2:0] limit_t3_q;
  logic inc_next_q;
  logic dec_next_q;
  logic [NumWays-1:0] mask_t3_q;
  logic [NumWays-1:0] busy_t3_q;

  // net change of one partition from the update now in its write cycle
  function automatic step_t step_of(logic [PartW-1:0] part, logic inc, logic [PartW-1:0] inc_part,
                                    logic dec, logic [PartW-1:0] dec_part);
    logic up;
    logic down;
    up   = inc && (inc_part == part);
    down = dec && (dec_part == part);
    if (up && !down) begin
      return 2'sd1;
    end
    if (down && !up) begin
      return -2'sd1;
    end
    return 2'sd0;
  endfunction

  function automatic logic reaches(diff_t diff, fwd_t change);
    diff_t bound;
    bound = -diff_t'(change);
    return diff >= bound;
  endfunction

  // lowest set bit, with a log-depth prefix OR in place of a borrow chain
  function automatic logic [NumWays-1:0] first_one(logic [NumWays-1:0] bits);
    logic [NumWays-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < NumWays; shift = shift * 2) begin
      below |= below << shift;
    end
    return bits & ~below;
  endfunction

  // way masks and limits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
      for (int p = 0; p < NumParts; p++) begin
        limit_q[p] <= CapW'(LineCount);
      end
    end else if (part_wr_valid_i) begin
      mask_q[part_wr_i.idx]  <= part_wr_i.mask;
      limit_q[part_wr_i.idx] <= part_wr_i.limit;
    end
  end

  // occupancy, written in the cycle after T3
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= 1'b0;
      inc_part_q <= '0;
      dec_q <= 1'b0;
      dec_part_q <= '0;
    end else begin
      inc_q <= occ_inc_valid_i;
      inc_part_q <= occ_inc_part_i;
      dec_q <= occ_dec_valid_i;
      dec_part_q <= occ_dec_part_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q <= '0;
    end else if (!(inc_q && dec_q && inc_part_q == dec_part_q)) begin
      if (inc_q) begin
        occ_q[inc_part_q] <= occ_q[inc_part_q] + 1'b1;
      end
      if (dec_q) begin
        occ_q[dec_part_q] <= occ_q[dec_part_q] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_rd_q <= '0;
    end else if (occ_rd_valid_i) begin
      occ_rd_q <= occ_q[occ_rd_part_i];
    end
  end

  assign occ_rd_data_o = occ_rd_q;

  // T1 partition lookup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      diff_t2_q <= '0;
      step_t2_q <= '0;
      mask_t2_q <= '0;
    end else begin
      diff_t2_q <= diff_t'({1'b0, occ_q[t1_part_i]}) - diff_t'({1'b0, limit_q[t1_part_i]});
      step_t2_q <= step_of(t1_part_i, inc_q, inc_part_q, dec_q, dec_part_q);
      mask_t2_q <= mask_q[t1_part_i];
    end
  end

  // T2 at-limit flags for each possible update still ahead at T3
  logic [NumWays-1:0] busy_t2;
  fwd_t fwd_t2;

  assign fwd_t2 = fwd_t'(step_t2_q) + fwd_t'(step_of(
      t2_part_i, inc_q, inc_part_q, dec_q, dec_part_q
  ));

  always_comb begin
    busy_t2 = '0;
    for (int t = 0; t < NumTrk; t++) begin
      if (busy_i[t].valid && busy_i[t].set == t2_set_i) begin
        busy_t2[busy_i[t].way] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_t3_q <= '0;
      mask_t3_q  <= '0;
      busy_t3_q  <= '0;
    end else begin
      limit_t3_q[0] <= reaches(diff_t2_q, fwd_t2 - 4'sd1);
      limit_t3_q[1] <= reaches(diff_t2_q, fwd_t2);
      limit_t3_q[2] <= reaches(diff_t2_q, fwd_t2 + 4'sd1);
      mask_t3_q <= mask_t2_q;
      busy_t3_q <= busy_t2;
    end
  end

  // the update decided at T3 is matched here against the op at T2 and used by that op
  // at T3, which keeps the partition compare off the T3 path
  logic [NumWays-1:0] owner_next;
  logic inc_next;
  logic dec_next;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      owner_next[w] = t3_entries_i[w].owner == t2_part_i;
    end
  end

  assign inc_next = occ_inc_valid_i && (occ_inc_part_i == t2_part_i);
  assign dec_next = occ_dec_valid_i && ((occ_dec_onehot_i & owner_next) != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_next_q <= 1'b0;
      dec_next_q <= 1'b0;
    end else begin
      inc_next_q <= inc_next;
      dec_next_q <= dec_next;
    end
  end

  // T3 victim choice
  step_t step_t3;
  logic at_limit;
  logic [NumWays-1:0] usable;
  logic [NumWays-1:0] free;
  logic [NumWays-1:0] own;
  logic [NumWays-1:0] blocked;
  logic [NumWays-1:0] cand;
  logic [NumLevels-1:0][NumWays-1:0] level;
  logic [NumLevels-1:0][NumWays-1:0] first;
  logic [NumLevels-1:1] level_any;
  logic [NumWays-1:0] free_cand;
  logic [NumWays-1:0] free_first;
  logic [NumWays-1:0] pick;
  logic [RripW-1:0] age;

  always_comb begin
    if (inc_next_q && !dec_next_q) begin
      at_limit = limit_t3_q[2];
    end else if (dec_next_q && !inc_next_q) begin
      at_limit = limit_t3_q[0];
    end else begin
      at_limit = limit_t3_q[1];
    end
  end

  assign step_t3 = step_t'({1'b0, inc_next_q}) - step_t'({1'b0, dec_next_q});

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      usable[w] = (t3_entries_i[w].state != TagRetired) && (t3_entries_i[w].state != TagLost);
      free[w] = t3_entries_i[w].state == TagInvalid;
      own[w] = ((t3_entries_i[w].state == TagValid) || (t3_entries_i[w].state == TagPending))
          && (t3_entries_i[w].owner == t3_part_i);
      blocked[w] = (t3_entries_i[w].state == TagPending) || busy_t3_q[w];
    end
  end

  assign cand = mask_t3_q & usable & (at_limit ? own : '1);

  always_comb begin
    for (int l = 0; l < NumLevels; l++) begin
      for (int w = 0; w < NumWays; w++) begin
        level[l][w] = cand[w] && (t3_rrip_i[w] == RripW'(l));
      end
      first[l] = first_one(level[l]);
    end
    for (int l = 1; l < NumLevels; l++) begin
      level_any[l] = |level[l];
    end
  end

  assign free_cand  = cand & free;
  assign free_first = first_one(free_cand);

  // an invalid candidate goes first, else the oldest level is brought to 3
  always_comb begin
    if (free_cand != '0) begin
      pick = free_first;
      age  = 2'd0;
    end else if (level_any[3]) begin
      pick = first[3];
      age  = 2'd0;
    end else if (level_any[2]) begin
      pick = first[2];
      age  = 2'd1;
    end else if (level_any[1]) begin
      pick = first[1];
      age  = 2'd2;
    end else begin
      pick = first[0];
      age  = 2'd3;
    end
  end

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      t3_rrip_aged_o[w] = cand[w] ? t3_rrip_i[w] + age : t3_rrip_i[w];
    end
  end

  assign t3_victim_found_o   = |cand;
  assign t3_victim_onehot_o  = pick;
  assign t3_victim_blocked_o = |(pick & blocked);

  `DORL_ASSERT(pick_onehot, $onehot0(pick))
  `DORL_ASSERT(step_matches, step_t3 == step_of(t3_part_i, inc_q, inc_part_q, dec_q, dec_part_q))
  `DORL_ASSERT(dec_onehot_part, occ_dec_valid_i |-> $onehot(occ_dec_onehot_i))
  `DORL_ASSERT(pick_is_cand, (pick & ~cand) == '0)
  `DORL_ASSERT(found_picks, t3_victim_found_o == (pick != '0))
  `DORL_ASSERT(
      inc_no_overflow,
      inc_q && !(dec_q && dec_part_q == inc_part_q) |-> occ_q[inc_part_q] < CapW'(LineCount))
  `DORL_ASSERT(dec_no_underflow,
               dec_q && !(inc_q && inc_part_q == dec_part_q) |-> occ_q[dec_part_q] != '0)
  `DORL_ASSERT_KNOWN(part_wr_valid_known, part_wr_valid_i)
  `DORL_ASSERT_KNOWN(occ_update_known, {occ_inc_valid_i, occ_dec_valid_i})

endmodule
