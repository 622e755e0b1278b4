`include "dorl_assert.svh"

module dorl_ras_ce
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [7:0] threshold_i,

    input logic ce_valid_i,
    input logic [SetW-1:0] ce_set_i,
    input logic [WayW-1:0] ce_way_i,

    input logic free_valid_i,
    input logic [SetW-1:0] free_set_i,
    input logic [WayW-1:0] free_way_i,

    output logic retire_valid_o,
    output logic [SetW-1:0] retire_set_o,
    output logic [WayW-1:0] retire_way_o,
    input logic retire_ready_i,

    input logic overflow_clear_i,
    output logic [31:0] info_o,
    output logic [CeTableEntries-1:0][31:0] entry_o
);

  localparam int unsigned N = CeTableEntries;
  localparam int unsigned IdxW = $clog2(N);
  localparam int unsigned CountW = 8;
  localparam int unsigned UsedW = IdxW + 1;

  // register fields
  localparam int unsigned InfoRetiredLsb = 8;
  localparam int unsigned InfoOverflowBit = 16;
  localparam int unsigned EntryWayLsb = 8;
  localparam int unsigned EntrySetLsb = 12;
  localparam int unsigned EntryRetiredBit = 30;
  localparam int unsigned EntryValidBit = 31;

  logic [N-1:0] valid_q;
  logic [N-1:0] retired_q;
  logic [N-1:0] pend_q;
  logic [CountW-1:0] count_q[N];
  logic [SetW-1:0] set_q[N];
  logic [WayW-1:0] way_q[N];
  logic [N-1:0] older_q[N];
  logic overflow_q;

  logic [N-1:0] match;
  logic [N-1:0] free_match;
  logic [N-1:0] empty;
  logic [N-1:0] candidate;
  logic [N-1:0] first_empty;
  logic [N-1:0] victim;
  logic [N-1:0] take;
  logic [N-1:0] bump;
  logic reach;
  logic [N-1:0] retire_pick;
  logic [CountW-1:0] count_old;
  logic [CountW-1:0] count_next;
  logic full;

  // lookup, free entry and replacement choice
  always_comb begin
    for (int i = 0; i < N; i++) begin
      match[i] = valid_q[i] && (set_q[i] == ce_set_i) && (way_q[i] == ce_way_i);
      free_match[i] = free_valid_i && valid_q[i] && (set_q[i] == free_set_i)
          && (way_q[i] == free_way_i);
      empty[i] = !valid_q[i];
      candidate[i] = valid_q[i] && !retired_q[i];
    end
  end

  always_comb begin
    first_empty = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (empty[i]) begin
        first_empty = '0;
        first_empty[i] = 1'b1;
      end
    end
  end

  // Lowest count, and of equal counts the entry taken first. Each pair is compared once, which
  // relies on the age bits of two valid entries being each other's inverse.
  logic [N-1:0] first_out[N];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      first_out[i] = '0;
    end
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        first_out[i][j] = (count_q[i] < count_q[j]) || (count_q[i] == count_q[j] && older_q[i][j]);
        first_out[j][i] = !first_out[i][j];
      end
    end
    for (int i = 0; i < N; i++) begin
      victim[i] = candidate[i];
      for (int j = 0; j < N; j++) begin
        if (j != i && candidate[j] && !first_out[i][j]) begin
          victim[i] = 1'b0;
        end
      end
    end
  end

  assign full = empty == '0;

  always_comb begin
    take = '0;
    bump = '0;
    if (ce_valid_i) begin
      if (match != '0) begin
        bump = match & ~retired_q;
      end else if (!full) begin
        take = first_empty;
      end else begin
        take = victim;
      end
    end
  end

  // one incrementer and one threshold compare for the entry that the event updates
  always_comb begin
    count_old = '0;
    for (int i = 0; i < N; i++) begin
      count_old |= bump[i] ? count_q[i] : '0;
    end
    if (take != '0) begin
      count_next = CountW'(1);
    end else begin
      count_next = (count_old == '1) ? count_old : count_old + 1'b1;
    end
    reach = ((take | bump) != '0) && (threshold_i != '0) && (count_next >= threshold_i);
  end

  // table update, a retired location keeps its count and a free of the location wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      retired_q <= '0;
      pend_q <= '0;
      overflow_q <= 1'b0;
      for (int i = 0; i < N; i++) begin
        count_q[i] <= '0;
        set_q[i]   <= '0;
        way_q[i]   <= '0;
        older_q[i] <= '0;
      end
    end else begin
      if (ce_valid_i && full && (candidate == '0) && (match == '0)) begin
        overflow_q <= 1'b1;
      end else if (overflow_clear_i) begin
        overflow_q <= 1'b0;
      end

      for (int i = 0; i < N; i++) begin
        if (take[i] || bump[i]) begin
          count_q[i] <= count_next;
        end
        if (take[i]) begin
          valid_q[i] <= 1'b1;
          retired_q[i] <= 1'b0;
          pend_q[i] <= 1'b0;
          set_q[i] <= ce_set_i;
          way_q[i] <= ce_way_i;
          older_q[i] <= '0;
        end else if (take != '0) begin
          older_q[i] <= older_q[i] | take;
        end
        if (reach && (take[i] || bump[i])) begin
          retired_q[i] <= 1'b1;
          pend_q[i] <= 1'b1;
        end
        if (retire_pick[i] && retire_ready_i) begin
          pend_q[i] <= 1'b0;
        end
        if (free_match[i] && !take[i]) begin
          valid_q[i] <= 1'b0;
          retired_q[i] <= 1'b0;
          pend_q[i] <= 1'b0;
          count_q[i] <= '0;
          set_q[i] <= '0;
          way_q[i] <= '0;
        end
      end
    end
  end

  // retirement steps, lowest entry first
  always_comb begin
    retire_pick = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (pend_q[i]) begin
        retire_pick = '0;
        retire_pick[i] = 1'b1;
      end
    end
  end

  always_comb begin
    retire_set_o = '0;
    retire_way_o = '0;
    for (int i = 0; i < N; i++) begin
      retire_set_o |= retire_pick[i] ? set_q[i] : '0;
      retire_way_o |= retire_pick[i] ? way_q[i] : '0;
    end
  end

  assign retire_valid_o = pend_q != '0;

`ifdef DORL_ASSERT_ON
  // a location is held by at most one entry
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        if (valid_q[i] && valid_q[j] && set_q[i] == set_q[j] && way_q[i] == way_q[j]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  `DORL_ASSERT(location_unique, !duplicate)

  // age bits of two valid entries are each other's inverse
  logic age_mismatch;

  always_comb begin
    age_mismatch = 1'b0;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        if (valid_q[i] && valid_q[j] && older_q[i][j] == older_q[j][i]) begin
          age_mismatch = 1'b1;
        end
      end
    end
  end

  `DORL_ASSERT(age_order, !age_mismatch)
`endif

  // register views
  always_comb begin
    logic [UsedW-1:0] used;
    logic [UsedW-1:0] retired;
    used = '0;
    retired = '0;
    for (int i = 0; i < N; i++) begin
      used += UsedW'(valid_q[i]);
      retired += UsedW'(retired_q[i]);
    end
    info_o = '0;
    info_o[UsedW-1:0] = used;
    info_o[InfoRetiredLsb+:UsedW] = retired;
    info_o[InfoOverflowBit] = overflow_q;
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry_o[i] = '0;
      entry_o[i][CountW-1:0] = count_q[i];
      entry_o[i][EntryWayLsb+:WayW] = way_q[i];
      entry_o[i][EntrySetLsb+:SetW] = set_q[i];
      entry_o[i][EntryRetiredBit] = retired_q[i];
      entry_o[i][EntryValidBit] = valid_q[i];
    end
  end

  `DORL_ASSERT(match_unique, $onehot0(match))
  `DORL_ASSERT(victim_unique, $onehot0(victim))
  `DORL_ASSERT(take_unique, $onehot0(take))
  `DORL_ASSERT(retired_valid, (retired_q & ~valid_q) == '0)
  `DORL_ASSERT(pend_retired, (pend_q & ~retired_q) == '0)
  `DORL_ASSERT(retire_handshake, retire_ready_i |-> retire_valid_o)
  `DORL_ASSERT_KNOWN(retire_valid_known, retire_valid_o)

endmodule
