`include "dorl_assert.svh"

module dorl_trk_req
  import dorl_pkg::*;
  import dorl_trk_entry_pkg::adm_flags_t;
  import dorl_trk_entry_pkg::adm_t;
  import dorl_trk_entry_pkg::adm_of;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,

    input logic req_valid_i,
    input line_req_t req_i,
    input adm_flags_t adm_flags_i,
    input logic [NumTrk-1:0] lbuf_poison_i,

    input logic [NumTrk-1:0] hold_i,
    input line_addr_t [NumTrk-1:0] addr_i,
    input logic sop_open_valid_i,
    input logic [SetW-1:0] sop_open_set_i,
    input logic [NumSop-1:0] sop_active_i,
    input logic [NumSop-1:0][SetW-1:0] sop_set_i,

    output logic tp_req_valid_o,
    output tp_req_t tp_req_o,
    input logic tp_req_ready_i,
    input logic tp_rsp_valid_i,
    input tp_rsp_t tp_rsp_i,

    output logic dop_valid_o,
    output data_op_t dop_o,
    input logic dop_ready_i,

    output logic mreq_valid_o,
    output mem_req_t mreq_o,
    input logic mreq_ready_i,

    output logic nreq_valid_o,
    output nalloc_req_t nreq_o,
    input logic nreq_ready_i,

    input logic [NumTrk-1:0] tp_fill_want_i,
    input logic [NumTrk-1:0] tp_replay_want_i,
    input logic [NumTrk-1:0] tp_wait_i,
    input logic [NumTrk-1:0] issue_ok_i,
    input tp_kind_e [NumTrk-1:0] tp_kind_i,
    input tag_state_e [NumTrk-1:0] tp_state_i,
    input logic [NumTrk-1:0] tp_dirty_i,
    input logic [NumTrk-1:0] tp_poison_i,
    input logic [NumTrk-1:0] dop_want_i,
    input data_op_e [NumTrk-1:0] dop_kind_i,
    input logic [NumTrk-1:0] dop_poison_i,
    input logic [NumTrk-1:0] credit_i,
    input logic [NumTrk-1:0] mreq_want_i,
    input logic [NumTrk-1:0] nreq_want_i,
    input logic [NumTrk-1:0] nreq_poison_i,
    input line_op_e [NumTrk-1:0] op_i,
    input logic [NumTrk-1:0] full_i,
    input logic [NumTrk-1:0][PortW-1:0] port_i,
    input logic [NumTrk-1:0][WayW-1:0] way_i,
    input logic [NumPorts-1:0][1:0] look_credit_i,
    output logic [NumPorts-1:0] look_take_o,

    output logic [NumTrk-1:0] tp_take_o,
    output logic [NumTrk-1:0] dop_take_o,
    output logic dop_take_rsp_o,
    output logic [NumTrk-1:0] dop_acc_o,
    output logic [NumTrk-1:0] mreq_take_o,
    output logic [NumTrk-1:0] nreq_take_o
);

  trk_pay_t adm_pay;
  trk_victim_t adm_victim;
  logic victim_we;

  // Request and victim fields are written once into a RAM per output channel. Every channel reads
  // its copy when a tracker enters the pick register, so the payload is registered with the rest
  // of the request when it moves on and no output is driven from a RAM. The stash target is not
  // stored here, because only notices carry it.
  assign adm_pay = '{
          addr: req_i.addr,
          part: req_i.part,
          src: req_i.src,
          txn: req_i.txn,
          stash_tgt: '0
      };
  // A dirty hit is recorded too, because a clean or clean-invalidate writes its own line back
  // with the owner of the entry, not with the requester's partition.
  assign adm_victim = '{tag: tp_rsp_i.victim_tag, part: tp_rsp_i.victim_part};
  assign victim_we = tp_rsp_valid_i && (32'(tp_rsp_i.trk) < NumTrk) &&
      (tp_rsp_i.result == TpMissAlloc || (tp_rsp_i.result == TpHit && tp_rsp_i.line_dirty));

  // admission from the registered flags of the retry unit
  adm_t adm;
  logic [NumTrk-1:0] adm_sel;
  logic adm_valid;
  trk_id_t adm_trk;

  assign adm = adm_of(req_valid_i, req_i, adm_flags_i);
  assign adm_sel = adm.sel;
  assign adm_valid = adm.valid;
  assign adm_trk = adm.trk;

  // A lookup bypasses the pick register only when no tracker that still holds its line and no
  // set-level step holds its set. The full issue check of dorl_trk_adm is logic, so this stricter
  // test is formed here from the CAM, entry and step flops. A tracker that has let go of its line
  // is decided and issues nothing more, so one whose response waits for a credit is passed.
  logic [SetW-1:0] req_set;
  logic [NumTrk-1:0] set_hold;
  logic [NumSop-1:0] set_step;
  logic open_prev_q;
  logic [SetW-1:0] open_prev_set_q;
  logic adm_clear;

  assign req_set = set_of(req_i.addr);

  always_comb begin
    for (int m = 0; m < NumTrk; m++) begin
      set_hold[m] = hold_i[m] && set_of(addr_i[m]) == req_set;
    end
    for (int k = 0; k < NumSop; k++) begin
      set_step[k] = sop_active_i[k] && sop_set_i[k] == req_set;
    end
  end

  assign adm_clear = !(|set_hold) && !(|set_step) && !(open_prev_q && open_prev_set_q == req_set);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_prev_q <= 1'b0;
      open_prev_set_q <= '0;
    end else begin
      open_prev_q <= sop_open_valid_i;
      open_prev_set_q <= sop_open_set_i;
    end
  end

  // tag requests: fills and updates, then replays, then lookups
  logic tp_valid_q;
  tp_req_t tp_q;
  logic tp_load;
  logic tp_fresh;
  logic tp_fresh_try;
  logic [NumTrk-1:0] tp_want;
  logic [2:0][NumTrk-1:0] tp_cand;
  logic tp_pick_valid;
  logic [NumTrk-1:0] tp_gnt;
  trk_id_t tp_idx;
  logic tp_pick_full;
  logic tp_move;
  logic tp_out_unused;
  tp_req_t tp_next;
  logic [NumTrk-1:0] tp_take_unused;
  logic [NumTrk-1:0] tp_moved;
  logic tp_pick_load;
  trk_id_t tp_next_idx;
  logic [NumTrk-1:0] tp_take_q;
  logic [NumTrk-1:0] fresh_take_q;
  logic [NumTrk-1:0] tp_lookup_want;

  assign tp_load = !tp_valid_q || tp_req_ready_i;
  assign tp_lookup_want = tp_wait_i & issue_ok_i;
  assign tp_want = tp_fill_want_i | tp_replay_want_i | tp_lookup_want;
  assign tp_cand = {tp_lookup_want & ~fresh_take_q, tp_replay_want_i, tp_fill_want_i};

  dorl_trk_pick #(
      .N(NumTrk),
      .Levels(3),
      .OutValid(1'b0)
  ) u_tp_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .want_i(tp_want),
      .cand_i(tp_cand),
      .ready_i(tp_load),
      .valid_o(tp_pick_valid),
      .move_o(tp_move),
      .out_valid_o(tp_out_unused),
      .gnt_o(tp_gnt),
      .idx_o(tp_idx),
      .take_o(tp_take_unused),
      .moved_o(tp_moved),
      .full_o(tp_pick_full),
      .load_o(tp_pick_load),
      .next_idx_o(tp_next_idx)
  );

  // The output register loads the admitted request whenever the pick register does not move
  // into it, and only its valid waits for the late ordering check. The pick register still
  // loads in that cycle, so a waiting tracker goes next.
  assign tp_fresh_try = tp_load && adm_valid && !tp_pick_valid;
  assign tp_fresh = tp_fresh_try && adm_clear;

  // A lookup issued in its admission cycle is reported to its tracker a cycle later, like a
  // take. Both kinds of take leave one register toward the entries.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_take_q <= '0;
      tp_take_q <= '0;
    end else begin
      fresh_take_q <= tp_fresh ? adm_sel : '0;
      tp_take_q <= tp_moved | (tp_fresh ? adm_sel : '0);
    end
  end

  assign tp_take_o = tp_take_q;

  // a lookup issued in its admission cycle bypasses the payload RAM
  logic [NumPorts-1:0] look_free;
  trk_pay_t tp_pay;
  tp_req_t tp_pick_fields;

  always_comb begin
    tp_pick_fields = '0;
    for (int n = 0; n < NumTrk; n++) begin
      if (tp_gnt[n]) begin
        tp_pick_fields.kind = tp_kind_e'(tp_pick_fields.kind | tp_kind_i[n]);
        tp_pick_fields.op = line_op_e'(tp_pick_fields.op | op_i[n]);
        tp_pick_fields.full = tp_pick_fields.full | full_i[n];
        tp_pick_fields.poison = tp_pick_fields.poison | tp_poison_i[n] |
            (tp_kind_i[n] == TpFill && lbuf_poison_i[n]);
        tp_pick_fields.way = tp_pick_fields.way | way_i[n];
        tp_pick_fields.state = tag_state_e'(tp_pick_fields.state | tp_state_i[n]);
        tp_pick_fields.dirty = tp_pick_fields.dirty | tp_dirty_i[n];
        tp_pick_fields.port = tp_pick_fields.port | port_i[n];
      end
    end
  end

  always_comb begin
    tp_next = '0;
    if (tp_fresh_try) begin
      tp_next.kind = TpLookup;
      tp_next.trk = adm_trk;
      tp_next.op = req_i.op;
      tp_next.full = &req_i.mask;
      tp_next.poison = req_i.poison;
      tp_next.state = TagInvalid;
      tp_next.port = req_i.port;
      tp_next.set = set_of(req_i.addr);
      tp_next.tag = tag_of(req_i.addr);
      tp_next.part = req_i.part;
      tp_next.src = req_i.src;
      tp_next.txn = req_i.txn;
    end else begin
      tp_next = tp_pick_fields;
      tp_next.trk = tp_idx;
      tp_next.set = set_of(tp_pay.addr);
      tp_next.tag = tag_of(tp_pay.addr);
      tp_next.part = tp_pay.part;
      tp_next.src = tp_pay.src;
      tp_next.txn = tp_pay.txn;
    end
    tp_next.credit = tp_next.kind == TpLookup && tp_next.op == OpRead && look_free[tp_next.port];
  end

  // Each port keeps up to two response credits set aside for read lookups. A credit used here
  // is counted off in the response block a cycle later, so it is not offered again meanwhile.
  logic [NumPorts-1:0] look_used_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      look_free[p] = look_credit_i[p] > 2'(look_used_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      look_used_q <= '0;
    end else begin
      look_used_q <= '0;
      if ((tp_fresh || tp_move) && tp_next.credit) begin
        look_used_q[tp_next.port] <= 1'b1;
      end
    end
  end

  assign look_take_o = look_used_q;

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_tp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid),
      .waddr_i(adm_trk),
      .wdata_i(adm_pay),
      .re_i(tp_pick_load),
      .raddr_i(tp_next_idx),
      .rdata_o(tp_pay)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_valid_q <= 1'b0;
    end else if (tp_load) begin
      tp_valid_q <= tp_fresh || tp_move;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tp_fresh_try || tp_move) begin
      tp_q <= tp_next;
    end
  end

  assign tp_req_o = tp_q;
  assign tp_req_valid_o = tp_valid_q;

  // data ops
  data_op_t dop_q;
  logic dop_pick_valid;
  logic [NumTrk-1:0] dop_gnt;
  trk_id_t dop_idx;
  logic dop_pick_full;
  logic dop_move;
  logic [NumTrk-1:0] dop_moved_unused;
  logic dop_pick_load;
  trk_id_t dop_next_idx;
  logic dop_take_rsp_q;
  logic [NumTrk-1:0] dop_acc_q;
  data_op_t dop_next;

  dorl_trk_pick #(
      .N(NumTrk)
  ) u_dop_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .want_i(dop_want_i),
      .cand_i(dop_want_i),
      .ready_i(dop_ready_i),
      .valid_o(dop_pick_valid),
      .move_o(dop_move),
      .out_valid_o(dop_valid_o),
      .gnt_o(dop_gnt),
      .idx_o(dop_idx),
      .take_o(dop_take_o),
      .moved_o(dop_moved_unused),
      .full_o(dop_pick_full),
      .load_o(dop_pick_load),
      .next_idx_o(dop_next_idx)
  );

  // the take and the acceptance reach the trackers from registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dop_take_rsp_q <= 1'b0;
      dop_acc_q <= '0;
    end else begin
      dop_take_rsp_q <= dop_move && dop_next.op == DoRdRsp;
      dop_acc_q <= '0;
      if (dop_valid_o && dop_ready_i) begin
        dop_acc_q[dop_q.trk] <= 1'b1;
      end
    end
  end

  assign dop_take_rsp_o = dop_take_rsp_q;
  assign dop_acc_o = dop_acc_q;

  // fields of the picked tracker, gathered with its one-hot grant
  data_op_e dop_pick_op;
  logic [WayW-1:0] dop_pick_way;
  logic dop_pick_poison;
  logic [PortW-1:0] dop_pick_port;
  logic dop_pick_victim;
  logic dop_pick_writeback;
  trk_pay_t dop_pay;
  trk_victim_t dop_vic;

  always_comb begin
    dop_pick_op = DoRdRsp;
    dop_pick_way = '0;
    dop_pick_poison = 1'b0;
    dop_pick_port = '0;
    dop_pick_victim = 1'b0;
    dop_pick_writeback = 1'b0;
    for (int n = 0; n < NumTrk; n++) begin
      if (dop_gnt[n]) begin
        dop_pick_op = data_op_e'(dop_pick_op | ((dop_kind_i[n] == DoRdRsp && !credit_i[n]) ?
                                                DoRdLbuf : dop_kind_i[n]));
        dop_pick_way = dop_pick_way | way_i[n];
        dop_pick_poison = dop_pick_poison | dop_poison_i[n];
        dop_pick_port = dop_pick_port | port_i[n];
        // a victim address is rebuilt from its tag, a dirty maintenance hit writes its own line
        dop_pick_victim = dop_pick_victim | (dop_kind_i[n] == DoRdVictim &&
            (op_i[n] == OpRead || op_i[n] == OpWrite || op_i[n] == OpStash));
        dop_pick_writeback = dop_pick_writeback | (dop_kind_i[n] == DoRdVictim) |
            (dop_kind_i[n] == DoRdKeep);
      end
    end
  end

  always_comb begin
    dop_next = '0;
    dop_next.op = dop_pick_op;
    dop_next.trk = dop_idx;
    dop_next.way = dop_pick_way;
    dop_next.poison = dop_pick_poison;
    dop_next.port = dop_pick_port;
    dop_next.set = set_of(dop_pay.addr);
    dop_next.src = dop_pay.src;
    dop_next.txn = dop_pay.txn;
    dop_next.addr = dop_pick_victim ? line_addr_of(slice_id_i, set_of(dop_pay.addr), dop_vic.tag) :
        dop_pay.addr;
    dop_next.part = dop_pick_writeback ? dop_vic.part : dop_pay.part;
  end

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_dop (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid),
      .waddr_i(adm_trk),
      .wdata_i(adm_pay),
      .re_i(dop_pick_load),
      .raddr_i(dop_next_idx),
      .rdata_o(dop_pay)
  );

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_victim_t))
  ) u_victim_dop (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(victim_we),
      .waddr_i(tp_rsp_i.trk),
      .wdata_i(adm_victim),
      .re_i(dop_pick_load),
      .raddr_i(dop_next_idx),
      .rdata_o(dop_vic)
  );

  always_ff @(posedge clk_i) begin
    if (dop_move) begin
      dop_q <= dop_next;
    end
  end

  assign dop_o = dop_q;

  // memory reads
  logic mreq_pick_valid;
  logic mreq_move;
  logic [NumTrk-1:0] mreq_gnt;
  trk_id_t mreq_idx;
  logic mreq_pick_full;
  logic [NumTrk-1:0] mreq_moved_unused;
  logic mreq_pick_load;
  trk_id_t mreq_next_idx;
  trk_id_t mreq_trk_q;
  trk_pay_t mreq_pay;
  trk_pay_t mreq_pay_q;

  dorl_trk_pick #(
      .N(NumTrk)
  ) u_mreq_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .want_i(mreq_want_i),
      .cand_i(mreq_want_i),
      .ready_i(mreq_ready_i),
      .valid_o(mreq_pick_valid),
      .move_o(mreq_move),
      .out_valid_o(mreq_valid_o),
      .gnt_o(mreq_gnt),
      .idx_o(mreq_idx),
      .take_o(mreq_take_o),
      .moved_o(mreq_moved_unused),
      .full_o(mreq_pick_full),
      .load_o(mreq_pick_load),
      .next_idx_o(mreq_next_idx)
  );

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_mreq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid),
      .waddr_i(adm_trk),
      .wdata_i(adm_pay),
      .re_i(mreq_pick_load),
      .raddr_i(mreq_next_idx),
      .rdata_o(mreq_pay)
  );

  always_ff @(posedge clk_i) begin
    if (mreq_move) begin
      mreq_trk_q <= mreq_idx;
      mreq_pay_q <= mreq_pay;
    end
  end

  assign mreq_o = '{trk: mreq_trk_q, addr: mreq_pay_q.addr, part: mreq_pay_q.part};

  // no-allocate writes
  logic nreq_pick_valid;
  logic nreq_move;
  logic [NumTrk-1:0] nreq_gnt;
  trk_id_t nreq_idx;
  logic nreq_pick_full;
  logic [NumTrk-1:0] nreq_moved_unused;
  logic nreq_pick_load;
  trk_id_t nreq_next_idx;
  trk_id_t nreq_trk_q;
  logic nreq_poison_q;
  trk_pay_t nreq_pay;
  trk_pay_t nreq_pay_q;

  dorl_trk_pick #(
      .N(NumTrk)
  ) u_nreq_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .want_i(nreq_want_i),
      .cand_i(nreq_want_i),
      .ready_i(nreq_ready_i),
      .valid_o(nreq_pick_valid),
      .move_o(nreq_move),
      .out_valid_o(nreq_valid_o),
      .gnt_o(nreq_gnt),
      .idx_o(nreq_idx),
      .take_o(nreq_take_o),
      .moved_o(nreq_moved_unused),
      .full_o(nreq_pick_full),
      .load_o(nreq_pick_load),
      .next_idx_o(nreq_next_idx)
  );

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_nreq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid),
      .waddr_i(adm_trk),
      .wdata_i(adm_pay),
      .re_i(nreq_pick_load),
      .raddr_i(nreq_next_idx),
      .rdata_o(nreq_pay)
  );

  always_ff @(posedge clk_i) begin
    if (nreq_move) begin
      nreq_trk_q <= nreq_idx;
      nreq_pay_q <= nreq_pay;
      nreq_poison_q <= |(nreq_gnt & (nreq_poison_i | lbuf_poison_i));
    end
  end

  assign nreq_o = '{
          trk: nreq_trk_q,
          addr: nreq_pay_q.addr,
          part: nreq_pay_q.part,
          poison: nreq_poison_q
      };

  // each channel uses only some payload and request fields
  logic unused_fields;
  assign unused_fields = ^{tp_pay, dop_pay, mreq_pay_q, nreq_pay_q, tp_pick_full, dop_pick_full,
                           mreq_pick_full, nreq_pick_full, mreq_gnt, req_i.data, req_i.stash_tgt, addr_i,
                           tp_take_unused, dop_moved_unused, mreq_moved_unused, nreq_moved_unused,
                           mreq_pick_valid, nreq_pick_valid, tp_out_unused,
                           tp_rsp_i.lost, tp_rsp_i.victim_valid,
                           tp_rsp_i.victim_dirty, tp_rsp_i.victim_poison, tp_rsp_i.ways,
                           tp_rsp_i.way, tp_rsp_i.line_poison, tp_rsp_i.data_op, tp_rsp_i.credit,
                           tp_rsp_i.port};

  // checks
  `DORL_ASSERT_KNOWN(tp_req_valid_known, tp_req_valid_o)
  `DORL_ASSERT_KNOWN(dop_valid_known, dop_valid_o)
  `DORL_ASSERT_KNOWN(mreq_valid_known, mreq_valid_o)
  `DORL_ASSERT_KNOWN(nreq_valid_known, nreq_valid_o)
  `DORL_ASSERT(tp_req_held, tp_req_valid_o && !tp_req_ready_i |=> tp_req_valid_o && $stable
                            (tp_req_o))
  `DORL_ASSERT(dop_held, dop_valid_o && !dop_ready_i |=> dop_valid_o && $stable(dop_o))
  `DORL_ASSERT(mreq_held, mreq_valid_o && !mreq_ready_i |=> mreq_valid_o && $stable(mreq_o))
  `DORL_ASSERT(nreq_held, nreq_valid_o && !nreq_ready_i |=> nreq_valid_o && $stable(nreq_o))
  `DORL_ASSERT(fresh_issue_or_pick, !(tp_fresh_try && tp_move))
  `DORL_ASSERT(look_credit_held, (tp_fresh || tp_move) && tp_next.credit |-> look_free[tp_next.port])

  // no channel reads the payload of the tracker admitted in the same cycle, and the payload of a
  // tracker in a pick register stays unwritten until it moves on
  `DORL_ASSERT(tp_pay_not_written, adm_valid |-> !tp_want[adm_trk])
  `DORL_ASSERT(tp_pay_held, tp_pick_valid && adm_valid |-> tp_idx != adm_trk)
  `DORL_ASSERT(dop_pay_not_written, adm_valid |-> !dop_want_i[adm_trk])
  `DORL_ASSERT(dop_pay_held, dop_pick_valid && adm_valid |-> dop_idx != adm_trk)
  `DORL_ASSERT(dop_victim_not_written, victim_we |-> !dop_want_i[tp_rsp_i.trk])
  `DORL_ASSERT(dop_victim_held, dop_pick_valid && victim_we |-> dop_idx != tp_rsp_i.trk)
  `DORL_ASSERT(mreq_pay_not_written, adm_valid |-> !mreq_want_i[adm_trk])
  `DORL_ASSERT(mreq_pay_held, mreq_pick_valid && adm_valid |-> mreq_idx != adm_trk)
  `DORL_ASSERT(nreq_pay_not_written, adm_valid |-> !nreq_want_i[adm_trk])
  `DORL_ASSERT(nreq_pay_held, nreq_pick_valid && adm_valid |-> nreq_idx != adm_trk)
  `DORL_ASSERT(one_admission, $onehot0(adm_sel) && (|adm_sel) == adm_valid)
  `DORL_ASSERT(bypass_passes_issue_check, (fresh_take_q & ~issue_ok_i) == '0)
  `DORL_ASSERT(let_go_issues_nothing, ((tp_wait_i | tp_replay_want_i | tp_fill_want_i | dop_want_i |
                                        mreq_want_i | nreq_want_i) & ~hold_i) == '0)

`ifdef DORL_ASSERT_ON
  // owner of the line each tracker writes back, kept apart from the victim RAM
  logic [NumTrk-1:0] owner_seen_q;
  logic [NumTrk-1:0][PartW-1:0] owner_q;
  logic dop_writeback;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_seen_q <= '0;
    end else begin
      if (adm_valid) begin
        owner_seen_q[adm_trk] <= 1'b0;
      end
      if (victim_we) begin
        owner_seen_q[tp_rsp_i.trk] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (victim_we) begin
      owner_q[tp_rsp_i.trk] <= tp_rsp_i.victim_part;
    end
  end

  assign dop_writeback = dop_o.op == DoRdVictim || dop_o.op == DoRdKeep;

  `DORL_ASSERT(writeback_owner_recorded, dop_valid_o && dop_writeback |->
                                         owner_seen_q[dop_o.trk])
  `DORL_ASSERT(writeback_takes_owner, dop_valid_o && dop_writeback |->
                                      dop_o.part == owner_q[dop_o.trk])
`endif

endmodule
