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
  localparam int unsigned SopWaitMax = 4;
  localparam int unsigned SopWaitW = $clog2(SopWaitMax + 1);
  localparam int unsigned LowW = SetW + InterleaveW;

  typedef tag_code_t [NumWays-1:0] tag_row_t;
  typedef logic [NumWays-1:0][RripW-1:0] rrip_row_t;
  typedef logic [NumWays-1:0][TagEccW-1:0] syn_row_t;

  // the global configuration does not affect tag decisions
  cfg_glb_t unused_cfg;
  assign unused_cfg = cfg_i;

  // a scan takes its op, scope and set from the request
  logic [$bits(maint_op_e)+$bits(maint_scope_e)+SliceW+SetW-1:0] unused_cmd;
  assign unused_cmd = {maint_cmd_i.op, maint_cmd_i.scope, maint_cmd_i.slice, maint_cmd_i.set};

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

  logic [SopWaitW-1:0] sop_wait_q;
  logic [NumWays-1:0] t3_scan_ways_q;
  logic t2_first_low_q;
  logic t2_last_low_q;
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

  // T0 admission, held back by any op of the set still in flight
  function automatic logic set_free(logic [SetW-1:0] set);
    logic blocked;
    blocked = (t1_valid_q && t1_req_q.set == set) || (t2_valid_q && t2_req_q.set == set)
        || (t3_valid_q && t3_req_q.set == set) || (t4_we_q && t4_set_q[0] == set[0]);
    return init_done_q && !blocked;
  endfunction

  // Tracker requests pass a two-entry skid buffer, so the ready leaves a flop. An empty buffer
  // passes the request on in its own cycle, which keeps the hit latency.
  logic [1:0] skid_count_q;
  tp_req_t [1:0] skid_q;
  logic skid_ready_q;
  logic skid_push;
  logic skid_pop;
  logic [1:0] skid_count_d;

  logic trk_valid;
  tp_req_t trk_req;
  logic trk_free;
  logic trk_take;
  logic sop_free;
  logic sop_first;
  logic sop_take;
  logic t0_accept;
  tp_req_t t0_req;

  // A slot request that is not taken at once waits in a one-entry register, so the slot ready
  // leaves a flop. An empty register passes the request on in its own cycle.
  logic sop_in_valid_q;
  tp_req_t sop_in_q;
  logic sop_in_ready_q;
  logic sop_valid;
  tp_req_t sop_req;
  logic sop_in_valid_d;

  assign sop_valid = sop_in_valid_q || (sop_req_valid_i && sop_in_ready_q);
  assign sop_req = sop_in_valid_q ? sop_in_q : sop_req_i;
  assign sop_in_valid_d = sop_valid && !sop_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sop_in_valid_q <= 1'b0;
      sop_in_ready_q <= 1'b1;
      sop_in_q <= '0;
    end else begin
      sop_in_valid_q <= sop_in_valid_d;
      sop_in_ready_q <= !sop_in_valid_d;
      if (!sop_in_valid_q) begin
        sop_in_q <= sop_req_i;
      end
    end
  end

  assign sop_req_ready_o = sop_in_ready_q;

  assign trk_valid = (skid_count_q != '0) || tp_req_valid_i;
  assign trk_req = (skid_count_q != '0) ? skid_q[0] : tp_req_i;

  // the slot port goes after the trackers until it has waited SopWaitMax cycles
  assign trk_free = set_free(trk_req.set);
  assign sop_free = set_free(sop_req.set);
  assign sop_first = sop_wait_q == SopWaitW'(SopWaitMax);
  assign sop_take = sop_valid && sop_free && (sop_first || !(trk_valid && trk_free));
  assign trk_take = trk_valid && trk_free && !(sop_valid && sop_free && sop_first);
  assign t0_accept = trk_take || sop_take;
  assign t0_req = sop_take ? sop_req : trk_req;

  assign tp_req_ready_o = skid_ready_q;
  assign skid_push = tp_req_valid_i && skid_ready_q && !(skid_count_q == '0 && trk_take);
  assign skid_pop = (skid_count_q != '0) && trk_take;
  assign skid_count_d = skid_count_q + 2'(skid_push) - 2'(skid_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_count_q <= '0;
      skid_ready_q <= 1'b1;
      skid_q <= '0;
    end else begin
      skid_count_q <= skid_count_d;
      skid_ready_q <= skid_count_d != 2'd2;
      if (skid_pop) begin
        skid_q[0] <= skid_push ? tp_req_i : skid_q[1];
      end else if (skid_push) begin
        skid_q[skid_count_q[0]] <= tp_req_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sop_wait_q <= '0;
    end else if (!sop_valid || sop_take) begin
      sop_wait_q <= '0;
    end else if (!sop_first) begin
      sop_wait_q <= sop_wait_q + 1'b1;
    end
  end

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
        req  = t0_accept && t0_req.set[0] == 1'(b);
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
      t3_hit_valid_q   <= t2_hit_valid;
      t3_hit_pending_q <= t2_hit_pending;
    end
  end

  // A line whose tag equals the tag of a range end has that end's interleave bits in this set,
  // so the bits below the tag are compared once per end at T1.
  logic [LowW-1:0] first_here;
  logic [LowW-1:0] last_here;

  assign first_here = LowW'(line_addr_of(slice_id_i, t1_req_q.set, tag_of(maint_cmd_i.first)));
  assign last_here  = LowW'(line_addr_of(slice_id_i, t1_req_q.set, tag_of(maint_cmd_i.last)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t2_first_low_q <= 1'b0;
      t2_last_low_q  <= 1'b0;
    end else if (t1_valid_q) begin
      t2_first_low_q <= first_here >= maint_cmd_i.first[LowW-1:0];
      t2_last_low_q  <= last_here <= maint_cmd_i.last[LowW-1:0];
    end
  end

  // ways that a set scan hands back
  logic [NumWays-1:0] t2_scan_ways;
  logic scan_named;
  logic scan_clears;

  assign scan_named  = t2_req_q.op != OpRead && t2_req_q.scope == ScopeSetWay;
  assign scan_clears = t2_req_q.op == OpCleanInv || t2_req_q.op == OpInv;

  always_comb begin
    for (int w = 0; w < NumWays; w++) begin
      logic valid;
      logic dead;
      logic in_range;
      valid = t2_entries[w].state == TagValid;
      dead = t2_entries[w].state == TagRetired || t2_entries[w].state == TagLost;
      in_range = ({t2_entries[w].tag, t2_first_low_q} >= {tag_of(maint_cmd_i.first), 1'b1}) &&
          ({t2_entries[w].tag, 1'b1} <= {tag_of(maint_cmd_i.last), t2_last_low_q});
      if (scan_named) begin
        t2_scan_ways[w] = (maint_cmd_i.way == WayW'(w)) && (valid || (scan_clears && dead));
      end else if (t2_req_q.op == OpRead) begin
        t2_scan_ways[w] = valid;
      end else if (t2_req_q.op != OpClean && !scan_clears) begin
        t2_scan_ways[w] = 1'b0;
      end else if (t2_req_q.scope == ScopeRange) begin
        t2_scan_ways[w] = valid && in_range;
      end else if (t2_req_q.scope == ScopePart) begin
        t2_scan_ways[w] = valid && (t2_entries[w].owner == maint_cmd_i.part);
      end else begin
        t2_scan_ways[w] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t3_scan_ways_q <= '0;
    end else if (t2_valid_q) begin
      t3_scan_ways_q <= t2_scan_ways;
    end
  end

  // the wide stage registers load every cycle and are read only behind a valid op
  always_ff @(posedge clk_i) begin
    t3_row_q  <= t2_row;
    t3_syn_q  <= t2_syn;
    t3_rrip_q <= t2_rrip;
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

  // Results leave a register one cycle after T3. A read hit that holds a response credit is
  // formed into a data op at T3 when the op register is free or being taken.
  tp_rsp_t rsp_next;
  logic rsp_valid_q;
  tp_rsp_t rsp_q;
  logic hop_valid_q;
  data_op_t hop_q;
  logic hop_form;

  assign hop_form = t3_valid_q && cmp_rsp.result == TpHit && t3_req_q.kind == TpLookup &&
      t3_req_q.op == OpRead && t3_req_q.credit && (!hop_valid_q || hop_ready_i);

  always_comb begin
    rsp_next = cmp_rsp;
    rsp_next.data_op = hop_form;
    rsp_next.credit = t3_req_q.credit;
    rsp_next.port = t3_req_q.port;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      hop_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= t3_valid_q;
      hop_valid_q <= hop_form || (hop_valid_q && !hop_ready_i);
    end
  end

  // the payload flops have no reset, which keeps their clock to output short at the ports
  always_ff @(posedge clk_i) begin
    if (t3_valid_q) begin
      rsp_q <= rsp_next;
    end
    if (hop_form) begin
      hop_q <= '{
          op: DoRdRsp,
          trk: t3_req_q.trk,
          set: t3_req_q.set,
          way: cmp_rsp.way,
          poison: cmp_rsp.line_poison,
          port: t3_req_q.port,
          src: t3_req_q.src,
          txn: t3_req_q.txn,
          addr: line_addr_of(slice_id_i, t3_req_q.set, t3_req_q.tag),
          part: t3_req_q.part,
          source: SrcRequest,
          maint: 1'b0
      };
    end
  end

  assign tp_rsp_valid_o = rsp_valid_q;
  assign tp_rsp_o = rsp_q;
  assign hop_valid_o = hop_valid_q;
  assign hop_o = hop_q;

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
  assign busy_late = rsp_valid_q && (32'(rsp_q.trk) < NumTrk) &&
      (rsp_q.result == TpHit || rsp_q.result == TpMerge) && t2_valid_q &&
      t2_req_q.set == t4_set_q;

  assign set_clash = (t1_valid_q && t2_valid_q && t1_req_q.set == t2_req_q.set)
      || (t1_valid_q && t3_valid_q && t1_req_q.set == t3_req_q.set)
      || (t2_valid_q && t3_valid_q && t2_req_q.set == t3_req_q.set);

`endif

  `DORL_ASSERT(no_tag_twice, t4_we_q && !init_busy_q |-> !tag_twice(write_row))
  `DORL_ASSERT(no_accept_in_init, t0_accept |-> init_done_q)
  `DORL_ASSERT(t4_write_own_bank, t4_we_q |-> !(t0_accept && t0_req.set[0] == t4_set_q[0]))
  `DORL_ASSERT(one_port_per_cycle, !(trk_take && sop_take))
  `DORL_ASSERT(sop_wait_bound, sop_first && sop_valid && sop_free |-> sop_take)
  `DORL_ASSERT(sop_trk_number, sop_take |-> sop_req.trk >= trk_id_t'(SopTrkBase))
  `DORL_ASSERT(sop_in_ready_empty, sop_in_ready_q == !sop_in_valid_q)
  `DORL_ASSERT(trk_number, trk_take |-> trk_req.trk < trk_id_t'(NumTrk))
  `DORL_ASSERT(skid_in_range, skid_count_q <= 2'd2)
  `DORL_ASSERT(skid_ready_room, skid_ready_q == (skid_count_q != 2'd2))
  `DORL_ASSERT(hop_has_credit, hop_form |-> t3_req_q.credit && t3_req_q.trk < trk_id_t'(NumTrk))
  `DORL_ASSERT(hop_held, hop_valid_o && !hop_ready_i |=> hop_valid_o && $stable(hop_o))
  `DORL_ASSERT(sop_no_credit, sop_take |-> !sop_req.credit)
  `DORL_ASSERT(one_op_per_set, !set_clash)
  `DORL_ASSERT(busy_before_t2, !busy_late)
  `DORL_ASSERT(rrip_read_after_write, t4_rrip_we_q && t1_valid_q |-> t4_set_q != t1_req_q.set)
  `DORL_ASSERT(vb_no_underflow, vb_take_q && !vb_release_i |-> vb_free_q != '0)
  `DORL_ASSERT(vb_no_overflow, vb_release_i && !vb_take_q |-> vb_free_q < VbCountW'(VbEntries))
  `DORL_ASSERT(repair_is_write, t4_repair_q |-> t4_we_q)
  `DORL_ASSERT(write_onehot, t4_we_q && !t4_repair_q |-> $onehot(t4_onehot_q))
  `DORL_ASSERT(repair_writes_row, t4_repair_q |-> t4_onehot_q == '0 && t4_repair_ways_q != '0)
  `DORL_ASSERT_KNOWN(req_valid_known, tp_req_valid_i)
  `DORL_ASSERT_KNOWN(req_known, tp_req_valid_i ? tp_req_i : '0)
  `DORL_ASSERT_KNOWN(sop_valid_known, sop_req_valid_i)
  `DORL_ASSERT_KNOWN(sop_req_known, sop_req_valid_i ? sop_req_i : '0)
  `DORL_ASSERT_KNOWN(rsp_valid_known, tp_rsp_valid_o)
  `DORL_ASSERT_KNOWN(rsp_known, tp_rsp_valid_o ? tp_rsp_o : '0)
  `DORL_ASSERT_KNOWN(hop_valid_known, hop_valid_o)
  `DORL_ASSERT_KNOWN(hop_known, hop_valid_o ? hop_o : '0)
  `DORL_ASSERT_KNOWN(release_known, vb_release_i)

endmodule
