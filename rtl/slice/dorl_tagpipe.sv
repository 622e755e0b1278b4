`include "dorl_assert.svh"

module dorl_tagpipe
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input cfg_glb_t cfg_i,
    input logic part_wr_valid_i,
    input part_wr_t part_wr_i,

    input logic tp_req_valid_i,
    input tp_req_t tp_req_i,
    output logic tp_req_ready_o,
    output logic tp_rsp_valid_o,
    output tp_rsp_t tp_rsp_o,
    input busy_way_t [NumTrk-1:0] busy_i,

    input logic vb_release_i,

    output logic tag_err_valid_o,
    output err_evt_t tag_err_o,

    input logic occ_rd_valid_i,
    input logic [PartW-1:0] occ_rd_part_i,
    output logic [CapW-1:0] occ_rd_data_o,

    output logic init_done_o
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankSets = NumSets / NumBanks;
  localparam int unsigned RowAddrW = SetW - 1;
  localparam int unsigned RowW = NumWays * TagCodeW;
  localparam int unsigned RripRowW = NumWays * RripW;
  localparam int unsigned RepairW = $clog2(RepairEntries);
  localparam int unsigned VbCountW = VbW + 1;

  typedef tag_code_t [NumWays-1:0] tag_row_t;
  typedef logic [NumWays-1:0][RripW-1:0] rrip_row_t;

  // the global configuration does not affect tag decisions
  cfg_glb_t unused_cfg;
  assign unused_cfg = cfg_i;

  logic init_busy_q;
  logic [SetW-1:0] init_set_q;
  logic init_done_q;

  logic t1_valid_q;
  tp_req_t t1_req_q;
  logic t2_valid_q;
  tp_req_t t2_req_q;
  logic t3_valid_q;
  tp_req_t t3_req_q;
  tag_row_t t3_row_q;

  logic t4_we_q;
  logic [SetW-1:0] t4_set_q;
  logic [NumWays-1:0] t4_onehot_q;
  tag_entry_t t4_entry_q;
  tag_row_t t4_row_q;
  logic t4_repair_q;
  logic [NumWays-1:0] t4_repair_ways_q;
  logic t4_ue_q;
  logic [NumWays-1:0] t4_report_q;
  tag_code_t t4_raw_q;
  logic t4_rrip_we_q;
  rrip_row_t t4_rrip_q;

  logic [RepairEntries-1:0] repair_valid_q;
  logic [RepairEntries-1:0][SetW-1:0] repair_set_q;
  logic [RepairEntries-1:0][NumWays-1:0] repair_onehot_q;
  tag_code_t [RepairEntries-1:0] repair_code_q;
  logic [RepairW-1:0] repair_ptr_q;

  logic [VbCountW-1:0] vb_free_q;
  logic vb_take_q;

  // lowest set bit, with a log-depth prefix OR in place of a borrow chain
  function automatic logic [NumWays-1:0] first_one(logic [NumWays-1:0] bits);
    logic [NumWays-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < NumWays; shift = shift * 2) begin
      below |= below << shift;
    end
    return bits & ~below;
  endfunction

  // initialization walk
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      init_set_q  <= '0;
      init_done_q <= 1'b0;
    end else if (init_busy_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == SetW'(NumSets - 1)) begin
        init_busy_q <= 1'b0;
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // T0 admission, held back by any op of the set still in flight
  logic hazard;
  logic bank_taken;
  logic t0_accept;

  assign hazard = (t1_valid_q && t1_req_q.set == tp_req_i.set)
      || (t2_valid_q && t2_req_q.set == tp_req_i.set)
      || (t3_valid_q && t3_req_q.set == tp_req_i.set);
  assign bank_taken = t4_we_q && (t4_set_q[0] == tp_req_i.set[0]);
  assign tp_req_ready_o = init_done_q && !hazard && !bank_taken;
  assign t0_accept = tp_req_valid_i && tp_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t1_req_q   <= '0;
      t2_valid_q <= 1'b0;
      t2_req_q   <= '0;
      t3_valid_q <= 1'b0;
      t3_req_q   <= '0;
    end else begin
      t1_valid_q <= t0_accept;
      t2_valid_q <= t1_valid_q;
      t3_valid_q <= t2_valid_q;
      if (t0_accept) begin
        t1_req_q <= tp_req_i;
      end
      if (t1_valid_q) begin
        t2_req_q <= t1_req_q;
      end
      if (t2_valid_q) begin
        t3_req_q <= t2_req_q;
      end
    end
  end

  // tag banks
  tag_code_t new_code;
  tag_row_t write_row;
  tag_row_t [NumBanks-1:0] bank_rdata;

  for (genvar b = 0; b < NumBanks; b++) begin : gen_bank
    logic req;
    logic we;
    logic [RowAddrW-1:0] addr;
    logic [RowW-1:0] wdata;
    logic [RowW-1:0] rdata;

    always_comb begin
      if (init_busy_q) begin
        req  = init_set_q[0] == 1'(b);
        we   = 1'b1;
        addr = init_set_q[SetW-1:1];
      end else if (t4_we_q && t4_set_q[0] == 1'(b)) begin
        req  = 1'b1;
        we   = 1'b1;
        addr = t4_set_q[SetW-1:1];
      end else begin
        req  = t0_accept && tp_req_i.set[0] == 1'(b);
        we   = 1'b0;
        addr = tp_req_i.set[SetW-1:1];
      end
    end

    assign wdata = write_row;
    assign bank_rdata[b] = rdata;

    dorl_ram_sp #(
        .Depth(BankSets),
        .Width(RowW),
        .Kind (2)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end

  // T2 row, with repaired entries taken from the repair table
  tag_row_t t2_row;

  always_comb begin
    t2_row = bank_rdata[t2_req_q.set[0]];
    for (int i = 0; i < RepairEntries; i++) begin
      if (repair_valid_q[i] && repair_set_q[i] == t2_req_q.set) begin
        for (int w = 0; w < NumWays; w++) begin
          if (repair_onehot_q[i][w]) begin
            t2_row[w] = repair_code_q[i];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (t2_valid_q) begin
      t3_row_q <= t2_row;
    end
  end

  // RRIP, read at T2 and written in the cycle after T3
  logic rrip_we;
  logic [SetW-1:0] rrip_waddr;
  logic [RripRowW-1:0] rrip_wdata;
  logic [RripRowW-1:0] rrip_rdata;
  rrip_row_t t3_rrip;

  assign rrip_we = init_busy_q || t4_rrip_we_q;
  assign rrip_waddr = init_busy_q ? init_set_q : t4_set_q;
  assign rrip_wdata = init_busy_q ? '0 : t4_rrip_q;
  assign t3_rrip = rrip_rdata;

  dorl_ram_1r1w #(
      .Depth(NumSets),
      .Width(RripRowW),
      .Kind (3)
  ) u_rrip (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (rrip_we),
      .waddr_i(rrip_waddr),
      .wdata_i(rrip_wdata),
      .re_i   (t2_valid_q),
      .raddr_i(t2_req_q.set),
      .rdata_o(rrip_rdata)
  );

  // partitions and victim choice
  logic victim_found;
  logic [NumWays-1:0] victim_onehot;
  logic victim_blocked;
  rrip_row_t rrip_aged;
  logic occ_inc;
  logic [PartW-1:0] occ_inc_part;
  logic occ_dec;
  logic [PartW-1:0] occ_dec_part;
  logic [NumWays-1:0] occ_dec_onehot;
  tag_entry_t [NumWays-1:0] t3_entries;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      t3_entries[w] = t3_row_q[w].entry;
    end
  end

  dorl_part u_part (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .part_wr_valid_i    (part_wr_valid_i),
      .part_wr_i          (part_wr_i),
      .t1_part_i          (t1_req_q.part),
      .t2_set_i           (t2_req_q.set),
      .t2_part_i          (t2_req_q.part),
      .busy_i             (busy_i),
      .t3_part_i          (t3_req_q.part),
      .t3_entries_i       (t3_entries),
      .t3_rrip_i          (t3_rrip),
      .t3_victim_found_o  (victim_found),
      .t3_victim_onehot_o (victim_onehot),
      .t3_victim_blocked_o(victim_blocked),
      .t3_rrip_aged_o     (rrip_aged),
      .occ_inc_valid_i    (occ_inc),
      .occ_inc_part_i     (occ_inc_part),
      .occ_dec_valid_i    (occ_dec),
      .occ_dec_part_i     (occ_dec_part),
      .occ_dec_onehot_i   (occ_dec_onehot),
      .occ_rd_valid_i     (occ_rd_valid_i),
      .occ_rd_part_i      (occ_rd_part_i),
      .occ_rd_data_o      (occ_rd_data_o)
  );

  // T3 decision
  logic wr_valid;
  logic [NumWays-1:0] wr_onehot;
  tag_entry_t wr_entry;
  tag_row_t t3_row_out;
  logic repair;
  logic [NumWays-1:0] repair_ways;
  logic repair_ue;
  logic [NumWays-1:0] report_onehot;
  tag_code_t report_raw;
  logic rrip_update;
  rrip_row_t rrip_new;
  logic vb_take;
  logic vb_empty;

  // a take is counted in the cycle after T3
  assign vb_empty = vb_free_q == VbCountW'(vb_take_q);

  dorl_tagpipe_cmp u_cmp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (t3_valid_q),
      .req_i           (t3_req_q),
      .row_i           (t3_row_q),
      .rrip_i          (t3_rrip),
      .vb_empty_i      (vb_empty),
      .victim_found_i  (victim_found),
      .victim_onehot_i (victim_onehot),
      .victim_blocked_i(victim_blocked),
      .rrip_aged_i     (rrip_aged),
      .rsp_o           (tp_rsp_o),
      .wr_valid_o      (wr_valid),
      .wr_onehot_o     (wr_onehot),
      .wr_entry_o      (wr_entry),
      .row_o           (t3_row_out),
      .repair_o        (repair),
      .repair_ways_o   (repair_ways),
      .repair_ue_o     (repair_ue),
      .report_onehot_o (report_onehot),
      .report_raw_o    (report_raw),
      .rrip_we_o       (rrip_update),
      .rrip_o          (rrip_new),
      .occ_inc_o       (occ_inc),
      .occ_inc_part_o  (occ_inc_part),
      .occ_dec_o       (occ_dec),
      .occ_dec_part_o  (occ_dec_part),
      .occ_dec_onehot_o(occ_dec_onehot),
      .vb_take_o       (vb_take)
  );

  assign tp_rsp_valid_o = t3_valid_q;

  // victim-buffer credit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_free_q <= VbCountW'(VbEntries);
      vb_take_q <= 1'b0;
    end else begin
      vb_take_q <= vb_take;
      if (vb_take_q && !vb_release_i) begin
        vb_free_q <= vb_free_q - 1'b1;
      end else if (vb_release_i && !vb_take_q) begin
        vb_free_q <= vb_free_q + 1'b1;
      end
    end
  end

  // T4 tag and RRIP writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_we_q <= 1'b0;
      t4_set_q <= '0;
      t4_onehot_q <= '0;
      t4_entry_q <= '0;
      t4_repair_q <= 1'b0;
      t4_repair_ways_q <= '0;
      t4_ue_q <= 1'b0;
      t4_report_q <= '0;
      t4_rrip_we_q <= 1'b0;
    end else begin
      t4_we_q <= wr_valid;
      t4_repair_q <= repair;
      t4_rrip_we_q <= rrip_update;
      if (t3_valid_q) begin
        t4_set_q <= t3_req_q.set;
        t4_onehot_q <= wr_onehot;
        t4_entry_q <= wr_entry;
        t4_repair_ways_q <= repair_ways;
        t4_ue_q <= repair_ue;
        t4_report_q <= report_onehot;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (t3_valid_q) begin
      t4_row_q  <= t3_row_out;
      t4_raw_q  <= report_raw;
      t4_rrip_q <= rrip_new;
    end
  end

  logic [TagEccW-1:0] new_check;
  tag_entry_t new_entry;

  assign new_entry = init_busy_q ? '0 : t4_entry_q;
  assign new_code  = '{entry: new_entry, check: new_check};

  dorl_secded_enc #(
      .DataWidth(TagEntryW)
  ) u_enc (
      .data_i (new_entry),
      .check_o(new_check)
  );

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      write_row[w] = (init_busy_q || t4_onehot_q[w]) ? new_code : t4_row_q[w];
    end
  end

  // repair table, kept in step with every write to its ways
  logic [RepairEntries-1:0][NumWays-1:0] repair_new;
  logic [RepairW:0] repair_count;

  always_comb begin
    logic [NumWays-1:0] left;
    left = t4_repair_q ? t4_repair_ways_q : '0;
    repair_count = '0;
    for (int k = 0; k < RepairEntries; k++) begin
      repair_new[k] = first_one(left);
      left &= ~repair_new[k];
      if (repair_new[k] != '0) begin
        repair_count = repair_count + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      repair_valid_q <= '0;
      repair_set_q <= '0;
      repair_onehot_q <= '0;
      repair_ptr_q <= '0;
    end else begin
      for (int k = 0; k < RepairEntries; k++) begin
        if (repair_new[k] != '0) begin
          repair_valid_q[repair_ptr_q+RepairW'(k)] <= 1'b1;
          repair_set_q[repair_ptr_q+RepairW'(k)] <= t4_set_q;
          repair_onehot_q[repair_ptr_q+RepairW'(k)] <= repair_new[k];
        end
      end
      repair_ptr_q <= repair_ptr_q + RepairW'(repair_count);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < RepairEntries; i++) begin
      if (repair_valid_q[i] && t4_we_q && repair_set_q[i] == t4_set_q
          && (repair_onehot_q[i] & t4_onehot_q) != '0) begin
        repair_code_q[i] <= new_code;
      end
    end
    for (int k = 0; k < RepairEntries; k++) begin
      for (int w = 0; w < NumWays; w++) begin
        if (repair_new[k][w]) begin
          repair_code_q[repair_ptr_q+RepairW'(k)] <= t4_row_q[w];
        end
      end
    end
  end

  // tag error report
  logic [TagEccW-1:0] raw_check;
  logic [WayW-1:0] t4_way;

  dorl_secded_enc #(
      .DataWidth(TagEntryW)
  ) u_syn_enc (
      .data_i (t4_raw_q.entry),
      .check_o(raw_check)
  );

  always_comb begin
    t4_way = '0;
    for (int w = 0; w < NumWays; w++) begin
      t4_way |= t4_report_q[w] ? WayW'(w) : '0;
    end
  end

  always_comb begin
    tag_err_o = '0;
    tag_err_o.cls = t4_ue_q ? ErrTagUe : ErrTagCe;
    tag_err_o.set = t4_set_q;
    tag_err_o.way = t4_way;
    tag_err_o.syn.s1 = 9'(raw_check ^ t4_raw_q.check);
  end

  assign tag_err_valid_o = t4_repair_q;

`ifdef DORL_ASSERT_ON
  function automatic logic tag_twice(tag_row_t row);
    logic twice;
    twice = 1'b0;
    for (int a = 0; a < NumWays; a++) begin
      for (int b = a + 1; b < NumWays; b++) begin
        if ((row[a].entry.state == TagValid || row[a].entry.state == TagPending)
            && (row[b].entry.state == TagValid || row[b].entry.state == TagPending)
            && row[a].entry.tag == row[b].entry.tag) begin
          twice = 1'b1;
        end
      end
    end
    return twice;
  endfunction

  logic set_clash;

  assign set_clash = (t1_valid_q && t2_valid_q && t1_req_q.set == t2_req_q.set)
      || (t1_valid_q && t3_valid_q && t1_req_q.set == t3_req_q.set)
      || (t2_valid_q && t3_valid_q && t2_req_q.set == t3_req_q.set);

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

  `DORL_ASSERT(no_tag_twice, t4_we_q && !init_busy_q |-> !tag_twice(write_row))
  `DORL_ASSERT(no_accept_in_init, t0_accept |-> init_done_q)
  `DORL_ASSERT(t4_write_own_bank, t4_we_q |-> !(t0_accept && tp_req_i.set[0] == t4_set_q[0]))
  `DORL_ASSERT(one_op_per_set, !set_clash)
  `DORL_ASSERT(rrip_read_after_write, t4_rrip_we_q && t2_valid_q |-> t4_set_q != t2_req_q.set)
  `DORL_ASSERT(vb_no_underflow, vb_take_q && !vb_release_i |-> vb_free_q != '0)
  `DORL_ASSERT(vb_no_overflow, vb_release_i && !vb_take_q |-> vb_free_q < VbCountW'(VbEntries))
  `DORL_ASSERT(repair_unique, repair_same == '0)
  `DORL_ASSERT(repair_is_write, t4_repair_q |-> t4_we_q)
  `DORL_ASSERT(write_onehot, t4_we_q && !t4_repair_q |-> $onehot(t4_onehot_q))
  `DORL_ASSERT(repair_writes_row, t4_repair_q |-> t4_onehot_q == '0 && t4_repair_ways_q != '0)
  `DORL_ASSERT_KNOWN(req_valid_known, tp_req_valid_i)
  `DORL_ASSERT_KNOWN(req_known, tp_req_valid_i ? tp_req_i : '0)
  `DORL_ASSERT_KNOWN(rsp_valid_known, tp_rsp_valid_o)
  `DORL_ASSERT_KNOWN(rsp_known, tp_rsp_valid_o ? tp_rsp_o : '0)
  `DORL_ASSERT_KNOWN(release_known, vb_release_i)
  `DORL_ASSERT_KNOWN(tag_err_known, tag_err_valid_o)

endmodule
