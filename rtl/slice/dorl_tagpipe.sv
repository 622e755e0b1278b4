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
    input logic sop_req_valid_i,
    input tp_req_t sop_req_i,
    output logic sop_req_ready_o,
    input maint_cmd_t maint_cmd_i,
    input logic [SliceW-1:0] slice_id_i,
    output logic tp_rsp_valid_o,
    output tp_rsp_t tp_rsp_o,
    output tag_entry_t [NumWays-1:0] scan_row_o,
    input busy_way_t [NumTrk-1:0] busy_i,

    output logic hop_valid_o,
    output data_op_t hop_o,
    input logic hop_ready_i,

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
  localparam int unsigned VbCountW = VbW + 1;

  typedef tag_code_t [NumWays-1:0] tag_row_t;
  typedef logic [NumWays-1:0][RripW-1:0] rrip_row_t;
  typedef logic [NumWays-1:0][TagEccW-1:0] syn_row_t;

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
  logic t1_chain_q;
  logic t1_near_q;
  logic t2_chain_q;
  logic t2_near_q;
  tag_row_t t3_row_q;
  syn_row_t t3_syn_q;
  logic [NumWays-1:0] t3_hit_valid_q;
  logic [NumWays-1:0] t3_hit_pending_q;
  rrip_row_t t3_rrip_q;

  logic t4_we_q;
  logic [SetW-1:0] t4_set_q;
  logic [NumWays-1:0] t4_onehot_q;
  tag_entry_t t4_entry_q;
  tag_row_t t4_row_q;
  logic t4_repair_q;
  logic [NumWays-1:0] t4_repair_ways_q;
  logic t4_ue_q;
  logic [NumWays-1:0] t4_report_q;
  logic [TagEccW-1:0] t4_syn_q;
  logic t4_rrip_we_q;
  rrip_row_t t4_rrip_q;

  logic [VbCountW-1:0] vb_free_q;
  logic vb_take_q;

  logic [NumWays-1:0] t3_scan_ways_q;
  err_src_e t4_source_q;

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

  // T0 admission
  logic t0_accept;
  tp_req_t t0_req;
  logic t0_chain;
  logic t0_near;

  dorl_tagpipe_in u_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_q),
      .tp_req_valid_i (tp_req_valid_i),
      .tp_req_i       (tp_req_i),
      .tp_req_ready_o (tp_req_ready_o),
      .sop_req_valid_i(sop_req_valid_i),
      .sop_req_i      (sop_req_i),
      .sop_req_ready_o(sop_req_ready_o),
      .t1_valid_i     (t1_valid_q),
      .t1_set_i       (t1_req_q.set),
      .t2_valid_i     (t2_valid_q),
      .t2_set_i       (t2_req_q.set),
      .t2_kind_i      (t2_req_q.kind),
      .t2_trk_i       (t2_req_q.trk),
      .t3_valid_i     (t3_valid_q),
      .t3_set_i       (t3_req_q.set),
      .t3_kind_i      (t3_req_q.kind),
      .t3_trk_i       (t3_req_q.trk),
      .t4_we_i        (t4_we_q),
      .t4_bank_i      (t4_set_q[0]),
      .t0_accept_o    (t0_accept),
      .t0_req_o       (t0_req),
      .t0_chain_o     (t0_chain),
      .t0_near_o      (t0_near)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t1_req_q   <= '0;
      t2_valid_q <= 1'b0;
      t2_req_q   <= '0;
      t3_valid_q <= 1'b0;
      t3_req_q   <= '0;
      t1_chain_q <= 1'b0;
      t1_near_q  <= 1'b0;
      t2_chain_q <= 1'b0;
      t2_near_q  <= 1'b0;
    end else begin
      t1_valid_q <= t0_accept;
      t2_valid_q <= t1_valid_q;
      t3_valid_q <= t2_valid_q;
      t1_chain_q <= t0_chain;
      t1_near_q  <= t0_near;
      t2_chain_q <= t1_chain_q;
      t2_near_q  <= t1_near_q;
      if (t0_accept) begin
        t1_req_q <= t0_req;
      end
      t2_req_q <= t1_req_q;
      t3_req_q <= t2_req_q;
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
        req  = t0_accept && !t0_chain && t0_req.set[0] == 1'(b);
        we   = 1'b0;
        addr = t0_req.set[SetW-1:1];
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

  // RRIP, read at T1 and written in the cycle after T3
  logic rrip_we;
  logic [SetW-1:0] rrip_waddr;
  logic [RripRowW-1:0] rrip_wdata;
  logic [RripRowW-1:0] rrip_rdata;
  rrip_row_t t2_rrip;

  assign rrip_we = init_busy_q || t4_rrip_we_q;
  assign rrip_waddr = init_busy_q ? init_set_q : t4_set_q;
  assign rrip_wdata = init_busy_q ? '0 : t4_rrip_q;
  assign t2_rrip = rrip_rdata;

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
      .re_i   (t1_valid_q),
      .raddr_i(t1_req_q.set),
      .rdata_o(rrip_rdata)
  );

  // T2 row, with repaired entries taken from the repair table
  tag_row_t t2_row;

  dorl_tagpipe_repair u_repair (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .t1_set_i        (t1_req_q.set),
      .t2_valid_i      (t2_valid_q),
      .bank_rdata_i    (bank_rdata),
      .t2_row_o        (t2_row),
      .t4_we_i         (t4_we_q),
      .t4_set_i        (t4_set_q),
      .t4_onehot_i     (t4_onehot_q),
      .t4_row_i        (t4_row_q),
      .t4_code_i       (new_code),
      .t4_repair_i     (t4_repair_q),
      .t4_repair_ways_i(t4_repair_ways_q),
      .t4_report_i     (t4_report_q),
      .t4_ue_i         (t4_ue_q),
      .t4_syn_i        (t4_syn_q),
      .t4_source_i     (t4_source_q),
      .tag_err_valid_o (tag_err_valid_o),
      .tag_err_o       (tag_err_o)
  );

  // T2 syndrome and tag compare of every way
  syn_row_t t2_syn;
  logic [NumWays-1:0] t2_hit_valid;
  logic [NumWays-1:0] t2_hit_pending;
  tag_entry_t [NumWays-1:0] t2_entries;

  for (genvar w = 0; w < NumWays; w++) begin : gen_way
    logic [TagEccW-1:0] check;

    dorl_secded_enc #(
        .DataWidth(TagEntryW)
    ) u_enc (
        .data_i (t2_row[w].entry),
        .check_o(check)
    );

    assign t2_syn[w] = check ^ t2_row[w].check;
    assign t2_entries[w] = t2_row[w].entry;
    assign t2_hit_valid[w] = (t2_row[w].entry.state == TagValid)
        && (t2_row[w].entry.tag == t2_req_q.tag);
    assign t2_hit_pending[w] = (t2_row[w].entry.state == TagPending)
        && (t2_row[w].entry.tag == t2_req_q.tag);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_hit_valid_q   <= '0;
      t3_hit_pending_q <= '0;
    end else if (t2_valid_q) begin
      t3_hit_valid_q   <= t2_chain_q ? '0 : t2_hit_valid;
      t3_hit_pending_q <= t2_chain_q ? '0 : t2_hit_pending;
    end
  end

  // ways that a set scan hands back
  dorl_tagpipe_scan u_scan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slice_id_i    (slice_id_i),
      .maint_cmd_i   (maint_cmd_i),
      .t1_valid_i    (t1_valid_q),
      .t1_set_i      (t1_req_q.set),
      .t2_valid_i    (t2_valid_q),
      .t2_op_i       (t2_req_q.op),
      .t2_scope_i    (t2_req_q.scope),
      .t2_entries_i  (t2_entries),
      .t3_scan_ways_o(t3_scan_ways_q)
  );

  // A chained op replaces its unread row with the row its predecessor leaves at T4. That is the
  // T4 row now when the predecessor was at T2 at its T0, and the row kept a cycle ago otherwise.
  tag_row_t fwd_row;
  tag_row_t fwd_row_q;
  tag_row_t chain_row;

  assign chain_row = t2_near_q ? fwd_row : fwd_row_q;

  // the wide stage registers load every cycle and are read only behind a valid op
  always_ff @(posedge clk_i) begin
    t3_row_q  <= t2_chain_q ? chain_row : t2_row;
    t3_syn_q  <= t2_chain_q ? '0 : t2_syn;
    t3_rrip_q <= t2_rrip;
    fwd_row_q <= fwd_row;
  end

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
      .t1_valid_i         (t1_valid_q),
      .t1_part_i          (t1_req_q.part),
      .t2_set_i           (t2_req_q.set),
      .t2_part_i          (t2_req_q.part),
      .t2_entries_i       (t2_entries),
      .t2_rrip_i          (t2_rrip),
      .busy_i             (busy_i),
      .t3_part_i          (t3_req_q.part),
      .t3_entries_i       (t3_entries),
      .t3_rrip_i          (t3_rrip_q),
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
  tp_rsp_t cmp_rsp;
  logic wr_valid;
  logic [NumWays-1:0] wr_onehot;
  tag_entry_t wr_entry;
  tag_row_t t3_row_out;
  logic repair;
  logic [NumWays-1:0] repair_ways;
  logic repair_ue;
  logic [NumWays-1:0] report_onehot;
  logic [TagEccW-1:0] report_syn;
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
      .syndrome_i      (t3_syn_q),
      .hit_valid_i     (t3_hit_valid_q),
      .hit_pending_i   (t3_hit_pending_q),
      .rrip_i          (t3_rrip_q),
      .scan_ways_i     (t3_scan_ways_q),
      .vb_empty_i      (vb_empty),
      .victim_found_i  (victim_found),
      .victim_onehot_i (victim_onehot),
      .victim_blocked_i(victim_blocked),
      .rrip_aged_i     (rrip_aged),
      .rsp_o           (cmp_rsp),
      .wr_valid_o      (wr_valid),
      .wr_onehot_o     (wr_onehot),
      .wr_entry_o      (wr_entry),
      .row_o           (t3_row_out),
      .repair_o        (repair),
      .repair_ways_o   (repair_ways),
      .repair_ue_o     (repair_ue),
      .report_onehot_o (report_onehot),
      .report_syn_o    (report_syn),
      .rrip_we_o       (rrip_update),
      .rrip_o          (rrip_new),
      .occ_inc_o       (occ_inc),
      .occ_inc_part_o  (occ_inc_part),
      .occ_dec_o       (occ_dec),
      .occ_dec_part_o  (occ_dec_part),
      .occ_dec_onehot_o(occ_dec_onehot),
      .vb_take_o       (vb_take)
  );

  // the row written back at T4 equals the row read whenever the result is not a replay
  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      scan_row_o[w] = t4_row_q[w].entry;
    end
  end

  // result and read hit op registers
  dorl_tagpipe_out u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slice_id_i    (slice_id_i),
      .t3_valid_i    (t3_valid_q),
      .t3_req_i      (t3_req_q),
      .cmp_rsp_i     (cmp_rsp),
      .tp_rsp_valid_o(tp_rsp_valid_o),
      .tp_rsp_o      (tp_rsp_o),
      .hop_valid_o   (hop_valid_o),
      .hop_o         (hop_o),
      .hop_ready_i   (hop_ready_i)
  );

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
      t4_syn_q <= '0;
      t4_source_q <= SrcRequest;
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
        t4_syn_q <= report_syn;
        t4_source_q <= t3_req_q.source;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    t4_row_q  <= t3_row_out;
    t4_rrip_q <= rrip_new;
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
      fwd_row[w]   = (t4_we_q && t4_onehot_q[w]) ? new_code : t4_row_q[w];
    end
  end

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
  logic busy_late;

  // A tracker exports the way of its hit or merge as busy one cycle after the registered result.
  // Victim choice reads busy ways at T2, which no op of the same set reaches before then.
  assign busy_late = tp_rsp_valid_o && (32'(tp_rsp_o.trk) < NumTrk) &&
      (tp_rsp_o.result == TpHit || tp_rsp_o.result == TpMerge) && t2_valid_q &&
      t2_req_q.set == t4_set_q;

  assign set_clash = (t1_valid_q && t2_valid_q && t1_req_q.set == t2_req_q.set)
      || (t1_valid_q && t3_valid_q && t1_req_q.set == t3_req_q.set && !t1_chain_q)
      || (t2_valid_q && t3_valid_q && t2_req_q.set == t3_req_q.set);

  // the predecessor of a chained op is at T4 in its T2 cycle, or was in its T1 cycle
  logic t4_valid_q;
  logic [SetW-1:0] t4_set_past_q;
  logic chain_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_valid_q <= 1'b0;
      t4_set_past_q <= '0;
    end else begin
      t4_valid_q <= t3_valid_q;
      t4_set_past_q <= t4_set_q;
    end
  end

  assign chain_lost = t2_valid_q && t2_chain_q && (t2_near_q ? !(t4_valid_q && t4_set_q == t2_req_q.set)
      : (t4_set_past_q != t2_req_q.set));

`endif

  `DORL_ASSERT(no_tag_twice, t4_we_q && !init_busy_q |-> !tag_twice(write_row))
  `DORL_ASSERT(no_accept_in_init, t0_accept |-> init_done_q)
  `DORL_ASSERT(t4_write_own_bank,
               t4_we_q |-> !(t0_accept && !t0_chain && t0_req.set[0] == t4_set_q[0]))
  `DORL_ASSERT(chain_set_way, t1_chain_q |-> t1_valid_q && t1_req_q.kind == TpSetWay)
  `DORL_ASSERT(chain_follows, !chain_lost)
  `DORL_ASSERT(one_op_per_set, !set_clash)
  `DORL_ASSERT(busy_before_t2, !busy_late)
  `DORL_ASSERT(rrip_read_after_write, t4_rrip_we_q && t1_valid_q |-> t4_set_q != t1_req_q.set)
  `DORL_ASSERT(vb_no_underflow, vb_take_q && !vb_release_i |-> vb_free_q != '0)
  `DORL_ASSERT(vb_no_overflow, vb_release_i && !vb_take_q |-> vb_free_q < VbCountW'(VbEntries))
  `DORL_ASSERT(repair_is_write, t4_repair_q |-> t4_we_q)
  `DORL_ASSERT(write_onehot, t4_we_q && !t4_repair_q |-> $onehot(t4_onehot_q))
  `DORL_ASSERT(repair_writes_row, t4_repair_q |-> t4_onehot_q == '0 && t4_repair_ways_q != '0)
  `DORL_ASSERT_KNOWN(release_known, vb_release_i)

endmodule
