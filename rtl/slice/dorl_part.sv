`include "dorl_assert.svh"

module dorl_part
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic part_wr_valid_i,
    input part_wr_t part_wr_i,

    input logic t1_valid_i,
    input logic [PartW-1:0] t1_part_i,
    input logic [SetW-1:0] t2_set_i,
    input logic [PartW-1:0] t2_part_i,
    input tag_entry_t [NumWays-1:0] t2_entries_i,
    input logic [NumWays-1:0][RripW-1:0] t2_rrip_i,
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
  typedef logic [NumWays-1:0][RripW-1:0] rrip_row_t;

  typedef struct packed {
    logic [NumWays-1:0] mask;
    logic [CapW-1:0] limit;
  } part_cfg_t;

  typedef struct packed {
    logic [NumWays-1:0] pick;
    logic [RripW-1:0]   age;
  } choice_t;

  localparam part_cfg_t CfgReset = '{mask: '1, limit: CapW'(LineCount)};

  logic clear_q;
  logic [PartW-1:0] clear_part_q;

  logic [NumParts-1:0] written_q;
  logic written_t2_q;

  logic inc_q;
  logic [PartW-1:0] inc_part_q;
  logic dec_q;
  logic [PartW-1:0] dec_part_q;
  logic inc_late_q;
  logic [PartW-1:0] inc_late_part_q;
  logic dec_late_q;
  logic [PartW-1:0] dec_late_part_q;

  logic occ_rd_ready_q;

  fwd_t step_t2_q;

  logic [2:0] limit_t3_q;
  logic inc_next_q;
  logic dec_next_q;
  logic [NumWays-1:0] cand_any_q;
  logic [NumWays-1:0] cand_own_q;
  choice_t choice_any_q;
  choice_t choice_own_q;
  logic blocked_any_q;
  logic blocked_own_q;

  // net change of one partition from one op's occupancy update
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

  // an invalid candidate goes first, else the oldest level is brought to 3
  function automatic choice_t choose(logic [NumWays-1:0] cand, logic [NumWays-1:0] free,
                                     rrip_row_t rrip);
    logic [NumLevels-1:0][NumWays-1:0] level;
    logic [NumWays-1:0] free_cand;
    choice_t choice;
    for (int l = 0; l < NumLevels; l++) begin
      for (int w = 0; w < NumWays; w++) begin
        level[l][w] = cand[w] && (rrip[w] == RripW'(l));
      end
    end
    free_cand = cand & free;
    if (free_cand != '0) begin
      choice.pick = first_one(free_cand);
      choice.age  = 2'd0;
    end else if (level[3] != '0) begin
      choice.pick = first_one(level[3]);
      choice.age  = 2'd0;
    end else if (level[2] != '0) begin
      choice.pick = first_one(level[2]);
      choice.age  = 2'd1;
    end else if (level[1] != '0) begin
      choice.pick = first_one(level[1]);
      choice.age  = 2'd2;
    end else begin
      choice.pick = first_one(level[0]);
      choice.age  = 2'd3;
    end
    return choice;
  endfunction

  // counters cleared one partition per cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= 1'b1;
      clear_part_q <= '0;
    end else if (clear_q) begin
      clear_part_q <= clear_part_q + 1'b1;
      if (clear_part_q == PartW'(NumParts - 1)) begin
        clear_q <= 1'b0;
      end
    end
  end

  // masks and limits, with the reset values until a partition is written
  logic part_wr_valid_q;
  part_wr_t part_wr_q;
  part_cfg_t cfg_wdata;
  part_cfg_t cfg_rdata;
  part_cfg_t cfg_t2;

  // A partition write is registered before it reaches the table, so the write pins of the
  // register file are driven from flops of this block. It takes effect one cycle after its input.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_wr_valid_q <= 1'b0;
    end else begin
      part_wr_valid_q <= part_wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (part_wr_valid_i) begin
      part_wr_q <= part_wr_i;
    end
  end

  assign cfg_wdata = '{mask: part_wr_q.mask, limit: part_wr_q.limit};

  dorl_ram_1r1w #(
      .Depth(NumParts),
      .Width($bits(part_cfg_t)),
      .Kind (9)
  ) u_cfg (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (part_wr_valid_q),
      .waddr_i(part_wr_q.idx),
      .wdata_i(cfg_wdata),
      .re_i   (t1_valid_i),
      .raddr_i(t1_part_i),
      .rdata_o(cfg_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      written_t2_q <= 1'b0;
    end else begin
      if (part_wr_valid_q) begin
        written_q[part_wr_q.idx] <= 1'b1;
      end
      if (t1_valid_i) begin
        written_t2_q <= written_q[t1_part_i];
      end
    end
  end

  assign cfg_t2 = written_t2_q ? cfg_rdata : CfgReset;

  // occupancy updates, decided at T3 and counted two cycles later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q <= 1'b0;
      inc_part_q <= '0;
      dec_q <= 1'b0;
      dec_part_q <= '0;
      inc_late_q <= 1'b0;
      inc_late_part_q <= '0;
      dec_late_q <= 1'b0;
      dec_late_part_q <= '0;
    end else begin
      inc_q <= occ_inc_valid_i;
      inc_part_q <= occ_inc_part_i;
      dec_q <= occ_dec_valid_i;
      dec_part_q <= occ_dec_part_i;
      inc_late_q <= inc_q;
      inc_late_part_q <= inc_part_q;
      dec_late_q <= dec_q;
      dec_late_part_q <= dec_part_q;
    end
  end

  // lines allocated and lines removed, so that each table takes one write per cycle
  logic [CapW-1:0] alloc_lookup;
  logic [CapW-1:0] alloc_read;
  logic [CapW-1:0] free_lookup;
  logic [CapW-1:0] free_read;

  dorl_part_count u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_valid_i (clear_q),
      .clear_part_i  (clear_part_q),
      .step_valid_i  (inc_q),
      .step_part_i   (inc_part_q),
      .lookup_valid_i(t1_valid_i),
      .lookup_part_i (t1_part_i),
      .lookup_count_o(alloc_lookup),
      .read_valid_i  (occ_rd_valid_i),
      .read_part_i   (occ_rd_part_i),
      .read_count_o  (alloc_read)
  );

  dorl_part_count u_free (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_valid_i (clear_q),
      .clear_part_i  (clear_part_q),
      .step_valid_i  (dec_q),
      .step_part_i   (dec_part_q),
      .lookup_valid_i(t1_valid_i),
      .lookup_part_i (t1_part_i),
      .lookup_count_o(free_lookup),
      .read_valid_i  (occ_rd_valid_i),
      .read_part_i   (occ_rd_part_i),
      .read_count_o  (free_read)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_rd_ready_q <= 1'b0;
    end else if (occ_rd_valid_i) begin
      occ_rd_ready_q <= !clear_q;
    end
  end

  assign occ_rd_data_o = occ_rd_ready_q ? alloc_read - free_read : '0;

  // T1 updates not yet in the tables
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_t2_q <= '0;
    end else begin
      step_t2_q <= fwd_t'(step_of(t1_part_i, inc_q, inc_part_q, dec_q, dec_part_q)) +
          fwd_t'(step_of(t1_part_i, inc_late_q, inc_late_part_q, dec_late_q, dec_late_part_q));
    end
  end

  // T2 at-limit flags for each possible update still ahead at T3
  logic [CapW-1:0] occ_t2;
  diff_t diff_t2;
  fwd_t fwd_t2;

  assign occ_t2  = alloc_lookup - free_lookup;
  assign diff_t2 = diff_t'({1'b0, occ_t2}) - diff_t'({1'b0, cfg_t2.limit});
  assign fwd_t2  = step_t2_q + fwd_t'(step_of(t2_part_i, inc_q, inc_part_q, dec_q, dec_part_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_t3_q <= '0;
    end else begin
      limit_t3_q[0] <= reaches(diff_t2, fwd_t2 - 4'sd1);
      limit_t3_q[1] <= reaches(diff_t2, fwd_t2);
      limit_t3_q[2] <= reaches(diff_t2, fwd_t2 + 4'sd1);
    end
  end

  // T2 busy ways
  logic [ NumTrk-1:0] busy_set;
  logic [NumWays-1:0] busy_t2;

  always_comb begin
    busy_t2 = '0;
    for (int t = 0; t < NumTrk; t++) begin
      busy_set[t] = busy_i[t].valid && (busy_i[t].set == t2_set_i);
      for (int w = 0; w < NumWays; w++) begin
        busy_t2[w] |= busy_set[t] && (busy_i[t].way == WayW'(w));
      end
    end
  end

  // T2 victim choice, once below the limit and once at it
  logic [NumWays-1:0] usable;
  logic [NumWays-1:0] free;
  logic [NumWays-1:0] own;
  logic [NumWays-1:0] blocked;
  logic [NumWays-1:0] cand_any;
  logic [NumWays-1:0] cand_own;
  choice_t choice_any;
  choice_t choice_own;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      usable[w] = (t2_entries_i[w].state != TagRetired) && (t2_entries_i[w].state != TagLost);
      free[w] = t2_entries_i[w].state == TagInvalid;
      own[w] = ((t2_entries_i[w].state == TagValid) || (t2_entries_i[w].state == TagPending))
          && (t2_entries_i[w].owner == t2_part_i);
      blocked[w] = (t2_entries_i[w].state == TagPending) || busy_t2[w];
    end
  end

  assign cand_any   = cfg_t2.mask & usable;
  assign cand_own   = cand_any & own;
  assign choice_any = choose(cand_any, free, t2_rrip_i);
  assign choice_own = choose(cand_own, free, t2_rrip_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_any_q <= '0;
      cand_own_q <= '0;
      choice_any_q <= '0;
      choice_own_q <= '0;
      blocked_any_q <= 1'b0;
      blocked_own_q <= 1'b0;
    end else begin
      cand_any_q <= cand_any;
      cand_own_q <= cand_own;
      choice_any_q <= choice_any;
      choice_own_q <= choice_own;
      blocked_any_q <= |(choice_any.pick & blocked);
      blocked_own_q <= |(choice_own.pick & blocked);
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

  // T3 pick by the at-limit flag
  step_t step_t3;
  logic at_limit;
  logic [NumWays-1:0] cand;
  choice_t choice;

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
  assign cand = at_limit ? cand_own_q : cand_any_q;
  assign choice = at_limit ? choice_own_q : choice_any_q;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      t3_rrip_aged_o[w] = cand[w] ? t3_rrip_i[w] + choice.age : t3_rrip_i[w];
    end
  end

  assign t3_victim_found_o   = cand != '0;
  assign t3_victim_onehot_o  = choice.pick;
  assign t3_victim_blocked_o = at_limit ? blocked_own_q : blocked_any_q;

  `DORL_ASSERT(pick_onehot, $onehot0(choice.pick))
  `DORL_ASSERT(step_matches, step_t3 == step_of(t3_part_i, inc_q, inc_part_q, dec_q, dec_part_q))
  `DORL_ASSERT(dec_onehot_part, occ_dec_valid_i |-> $onehot(occ_dec_onehot_i))
  `DORL_ASSERT(pick_is_cand, (choice.pick & ~cand) == '0)
  `DORL_ASSERT(found_picks, t3_victim_found_o == (choice.pick != '0))
  `DORL_ASSERT(occ_in_range, $past(t1_valid_i) && !clear_q |-> occ_t2 <= CapW'(LineCount))
  `DORL_ASSERT(no_update_in_clear, clear_q |-> !inc_q && !dec_q)
  `DORL_ASSERT_KNOWN(part_wr_valid_known, part_wr_valid_i)
  `DORL_ASSERT_KNOWN(occ_update_known, {occ_inc_valid_i, occ_dec_valid_i})

endmodule
