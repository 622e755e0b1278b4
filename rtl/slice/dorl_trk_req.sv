`include "dorl_assert.svh"

module dorl_trk_req
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,

    input logic adm_valid_i,
    input trk_id_t adm_trk_i,
    input line_req_t req_i,
    input logic adm_clear_i,
    output logic fresh_issue_o,

    output logic adm_wr_valid_o,
    output trk_id_t adm_wr_trk_o,
    output code_line_t adm_wr_data_o,
    output line_mask_t adm_wr_mask_o,
    input logic [NumTrk-1:0] lbuf_poison_i,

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
    input logic [NumTrk-1:0] tp_lookup_want_i,
    input tp_kind_e [NumTrk-1:0] tp_kind_i,
    input tag_state_e [NumTrk-1:0] tp_state_i,
    input logic [NumTrk-1:0] tp_dirty_i,
    input logic [NumTrk-1:0] tp_poison_i,
    input logic [NumTrk-1:0] hit_i,
    input logic [NumTrk-1:0] dop_want_i,
    input data_op_e [NumTrk-1:0] dop_kind_i,
    input logic [NumTrk-1:0] dop_poison_i,
    input logic [NumTrk-1:0] credit_i,
    input logic [NumTrk-1:0] mreq_want_i,
    input logic [NumTrk-1:0] nreq_want_i,
    input logic [NumTrk-1:0] nreq_poison_i,
    input logic [NumTrk-1:0] is_read_i,
    input line_op_e [NumTrk-1:0] op_i,
    input logic [NumTrk-1:0] full_i,
    input logic [NumTrk-1:0] poison_i,
    input logic [NumTrk-1:0][PortW-1:0] port_i,
    input logic [NumTrk-1:0][WayW-1:0] way_i,
    input logic [NumPorts-1:0] credit_nz_i,

    output logic [NumTrk-1:0] tp_take_o,
    output logic [NumTrk-1:0] dop_take_o,
    output logic dop_open_o,
    output logic [NumTrk-1:0] dop_acc_o,
    output logic [NumTrk-1:0] mreq_take_o,
    output logic [NumTrk-1:0] nreq_take_o,
    output logic [NumPorts-1:0] fresh_take_o
);

  trk_pay_t adm_pay;
  trk_victim_t adm_victim;
  logic victim_we;
  trk_id_t rsp_trk;

  // Request and victim fields are written once into a RAM per output channel, and each channel
  // reads its copy with the tracker in its pick register. The read data is the payload half of
  // the channel's output register and holds while the channel is stalled.
  assign adm_pay = '{
          addr: req_i.addr,
          part: req_i.part,
          src: req_i.src,
          txn: req_i.txn,
          stash_tgt: req_i.stash_tgt
      };
  assign adm_victim = '{tag: tp_rsp_i.victim_tag, part: tp_rsp_i.victim_part};
  assign victim_we = tp_rsp_valid_i && (32'(tp_rsp_i.trk) < NumTrk) &&
      (tp_rsp_i.result == TpMissAlloc);
  assign rsp_trk = tp_rsp_i.trk;

  // data and mask into the line buffer, an empty mask for ops that carry no data
  assign adm_wr_valid_o = adm_valid_i;
  assign adm_wr_trk_o = adm_trk_i;
  assign adm_wr_data_o = req_i.data;
  assign adm_wr_mask_o = (req_i.op == OpWrite || req_i.op == OpStash) ? req_i.mask : '0;

  // tag requests: fills and updates, then replays, then lookups
  logic tp_valid_q;
  tp_req_t tp_q;
  logic tp_load;
  logic tp_fresh;
  logic tp_fresh_try;
  logic [NumTrk-1:0] tp_want;
  logic [NumTrk-1:0] tp_cand;
  logic tp_pick_valid;
  logic [NumTrk-1:0] tp_gnt;
  trk_id_t tp_idx;
  logic tp_pick_full;
  logic tp_move;
  tp_req_t tp_next;

  assign tp_load = !tp_valid_q || tp_req_ready_i;
  assign tp_want = tp_fill_want_i | tp_replay_want_i | tp_lookup_want_i;
  assign tp_cand = (|tp_fill_want_i) ? tp_fill_want_i :
      ((|tp_replay_want_i) ? tp_replay_want_i : tp_lookup_want_i);

  dorl_trk_pick #(
      .N(NumTrk)
  ) u_tp_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .want_i(tp_want),
      .cand_i(tp_cand),
      .move_i(tp_load),
      .valid_o(tp_pick_valid),
      .gnt_o(tp_gnt),
      .idx_o(tp_idx),
      .take_o(tp_take_o),
      .full_o(tp_pick_full)
  );

  // The output register loads the admitted request whenever the pick register does not move
  // into it, and only its valid waits for the late ordering check. The pick register still
  // loads in that cycle, so a waiting tracker goes next.
  assign tp_fresh_try = tp_load && adm_valid_i && !tp_pick_valid;
  assign tp_fresh = tp_fresh_try && adm_clear_i;
  assign tp_move = tp_pick_valid && tp_load;
  assign fresh_issue_o = tp_fresh;

  // a lookup issued in its admission cycle bypasses the payload RAM
  logic tp_fresh_q;
  logic [SetW-1:0] tp_fresh_set_q;
  logic [TagW-1:0] tp_fresh_tag_q;
  logic [PartW-1:0] tp_fresh_part_q;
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
      end
    end
  end

  always_comb begin
    tp_next = '0;
    if (tp_fresh_try) begin
      tp_next.kind = TpLookup;
      tp_next.trk = adm_trk_i;
      tp_next.op = req_i.op;
      tp_next.full = &req_i.mask;
      tp_next.poison = req_i.poison;
      tp_next.state = TagInvalid;
    end else begin
      tp_next = tp_pick_fields;
      tp_next.trk = tp_idx;
    end
  end

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_tp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid_i),
      .waddr_i(adm_trk_i),
      .wdata_i(adm_pay),
      .re_i(tp_move),
      .raddr_i(tp_idx),
      .rdata_o(tp_pay)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_valid_q <= 1'b0;
      tp_fresh_q <= 1'b0;
    end else if (tp_load) begin
      tp_valid_q <= tp_fresh || tp_move;
      tp_fresh_q <= tp_fresh_try;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tp_fresh_try || tp_move) begin
      tp_q <= tp_next;
    end
    if (tp_fresh_try) begin
      tp_fresh_set_q  <= set_of(req_i.addr);
      tp_fresh_tag_q  <= tag_of(req_i.addr);
      tp_fresh_part_q <= req_i.part;
    end
  end

  always_comb begin
    tp_req_o = tp_q;
    tp_req_o.set = tp_fresh_q ? tp_fresh_set_q : set_of(tp_pay.addr);
    tp_req_o.tag = tp_fresh_q ? tp_fresh_tag_q : tag_of(tp_pay.addr);
    tp_req_o.part = tp_fresh_q ? tp_fresh_part_q : tp_pay.part;
  end

  assign tp_req_valid_o = tp_valid_q;

  // data ops, a hit goes out in the cycle after its tag result
  logic dop_valid_q;
  data_op_t dop_q;
  logic dop_load;
  logic hit_evt;
  logic fresh_ok;
  logic fresh_last_q;
  logic fresh_credit;
  logic dop_pick_valid;
  logic [NumTrk-1:0] dop_gnt;
  trk_id_t dop_idx;
  logic dop_pick_full;
  logic dop_move;
  logic dop_read;
  trk_id_t dop_trk;
  data_op_t dop_next;

  // The open flag comes from flops and the ready alone, because the entries act on it.
  assign dop_load = !dop_valid_q || dop_ready_i;
  assign dop_open_o = dop_load && !(fresh_last_q && dop_pick_full);
  assign hit_evt = |hit_i;
  assign fresh_ok = hit_evt && dop_open_o;
  assign fresh_credit = credit_nz_i[port_i[rsp_trk]];

  dorl_trk_pick #(
      .N(NumTrk)
  ) u_dop_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .want_i(dop_want_i),
      .cand_i(dop_want_i),
      .move_i(dop_load && !fresh_ok),
      .valid_o(dop_pick_valid),
      .gnt_o(dop_gnt),
      .idx_o(dop_idx),
      .take_o(dop_take_o),
      .full_o(dop_pick_full)
  );

  assign dop_move = dop_pick_valid && dop_load && !fresh_ok;

  always_comb begin
    dop_acc_o = '0;
    if (dop_valid_q && dop_ready_i) begin
      dop_acc_o[dop_q.trk] = 1'b1;
    end
  end

  always_comb begin
    fresh_take_o = '0;
    if (fresh_ok) begin
      fresh_take_o[port_i[rsp_trk]] = is_read_i[rsp_trk] && fresh_credit;
    end
  end

  // fields of the picked tracker, gathered with its one-hot grant
  data_op_e dop_pick_op;
  logic [WayW-1:0] dop_pick_way;
  logic dop_pick_poison;
  logic [PortW-1:0] dop_pick_port;
  logic dop_pick_victim;
  logic dop_victim;
  logic dop_victim_q;
  trk_pay_t dop_pay;
  trk_victim_t dop_vic;

  always_comb begin
    dop_pick_op = DoRdRsp;
    dop_pick_way = '0;
    dop_pick_poison = 1'b0;
    dop_pick_port = '0;
    dop_pick_victim = 1'b0;
    for (int n = 0; n < NumTrk; n++) begin
      if (dop_gnt[n]) begin
        dop_pick_op = data_op_e'(dop_pick_op | ((dop_kind_i[n] == DoRdRsp && !credit_i[n]) ?
                                                DoRdLbuf : dop_kind_i[n]));
        dop_pick_way = dop_pick_way | way_i[n];
        dop_pick_poison = dop_pick_poison | dop_poison_i[n] |
            (dop_kind_i[n] == DoWrLbuf && lbuf_poison_i[n]);
        dop_pick_port = dop_pick_port | port_i[n];
        // a victim address is rebuilt from its tag, a dirty maintenance hit writes its own line
        dop_pick_victim = dop_pick_victim | (dop_kind_i[n] == DoRdVictim &&
            (op_i[n] == OpRead || op_i[n] == OpWrite || op_i[n] == OpStash));
      end
    end
  end

  always_comb begin
    dop_next = '0;
    dop_victim = 1'b0;
    if (fresh_ok) begin
      dop_next.op = is_read_i[rsp_trk] ? (fresh_credit ? DoRdRsp : DoRdLbuf) : DoWrLbuf;
      dop_next.trk = rsp_trk;
      dop_next.way = tp_rsp_i.way;
      dop_next.poison = is_read_i[rsp_trk] ? tp_rsp_i.line_poison :
          (poison_i[rsp_trk] || (tp_rsp_i.line_poison && !full_i[rsp_trk]));
      dop_next.port = port_i[rsp_trk];
    end else begin
      dop_next.op = dop_pick_op;
      dop_next.trk = dop_idx;
      dop_next.way = dop_pick_way;
      dop_next.poison = dop_pick_poison;
      dop_next.port = dop_pick_port;
      dop_victim = dop_pick_victim;
    end
  end

  assign dop_read = fresh_ok || dop_move;
  assign dop_trk  = fresh_ok ? rsp_trk : dop_idx;

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_dop (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid_i),
      .waddr_i(adm_trk_i),
      .wdata_i(adm_pay),
      .re_i(dop_read),
      .raddr_i(dop_trk),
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
      .re_i(dop_read),
      .raddr_i(dop_trk),
      .rdata_o(dop_vic)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dop_valid_q  <= 1'b0;
      fresh_last_q <= 1'b0;
      dop_victim_q <= 1'b0;
    end else if (dop_load) begin
      dop_valid_q  <= dop_read;
      fresh_last_q <= fresh_ok;
      dop_victim_q <= dop_victim;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dop_read) begin
      dop_q <= dop_next;
    end
  end

  always_comb begin
    dop_o = dop_q;
    dop_o.set = set_of(dop_pay.addr);
    dop_o.src = dop_pay.src;
    dop_o.txn = dop_pay.txn;
    dop_o.addr = dop_victim_q ? line_addr_of(slice_id_i, set_of(dop_pay.addr), dop_vic.tag) :
        dop_pay.addr;
    dop_o.part = dop_victim_q ? dop_vic.part : dop_pay.part;
  end

  assign dop_valid_o = dop_valid_q;

  // memory reads
  logic mreq_valid_q;
  logic mreq_load;
  logic mreq_pick_valid;
  logic mreq_move;
  logic [NumTrk-1:0] mreq_gnt;
  trk_id_t mreq_idx;
  logic mreq_pick_full;
  trk_id_t mreq_trk_q;
  trk_pay_t mreq_pay;

  assign mreq_load = !mreq_valid_q || mreq_ready_i;

  dorl_trk_pick #(
      .N(NumTrk)
  ) u_mreq_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .want_i(mreq_want_i),
      .cand_i(mreq_want_i),
      .move_i(mreq_load),
      .valid_o(mreq_pick_valid),
      .gnt_o(mreq_gnt),
      .idx_o(mreq_idx),
      .take_o(mreq_take_o),
      .full_o(mreq_pick_full)
  );

  assign mreq_move = mreq_pick_valid && mreq_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mreq_valid_q <= 1'b0;
    end else if (mreq_load) begin
      mreq_valid_q <= mreq_move;
    end
  end

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_mreq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid_i),
      .waddr_i(adm_trk_i),
      .wdata_i(adm_pay),
      .re_i(mreq_move),
      .raddr_i(mreq_idx),
      .rdata_o(mreq_pay)
  );

  always_ff @(posedge clk_i) begin
    if (mreq_move) begin
      mreq_trk_q <= mreq_idx;
    end
  end

  assign mreq_o = '{trk: mreq_trk_q, addr: mreq_pay.addr, part: mreq_pay.part};
  assign mreq_valid_o = mreq_valid_q;

  // no-allocate writes
  logic nreq_valid_q;
  logic nreq_load;
  logic nreq_pick_valid;
  logic nreq_move;
  logic [NumTrk-1:0] nreq_gnt;
  trk_id_t nreq_idx;
  logic nreq_pick_full;
  trk_id_t nreq_trk_q;
  logic nreq_poison_q;
  trk_pay_t nreq_pay;

  assign nreq_load = !nreq_valid_q || nreq_ready_i;

  dorl_trk_pick #(
      .N(NumTrk)
  ) u_nreq_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .want_i(nreq_want_i),
      .cand_i(nreq_want_i),
      .move_i(nreq_load),
      .valid_o(nreq_pick_valid),
      .gnt_o(nreq_gnt),
      .idx_o(nreq_idx),
      .take_o(nreq_take_o),
      .full_o(nreq_pick_full)
  );

  assign nreq_move = nreq_pick_valid && nreq_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nreq_valid_q <= 1'b0;
    end else if (nreq_load) begin
      nreq_valid_q <= nreq_move;
    end
  end

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_nreq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid_i),
      .waddr_i(adm_trk_i),
      .wdata_i(adm_pay),
      .re_i(nreq_move),
      .raddr_i(nreq_idx),
      .rdata_o(nreq_pay)
  );

  always_ff @(posedge clk_i) begin
    if (nreq_move) begin
      nreq_trk_q <= nreq_idx;
      nreq_poison_q <= |(nreq_gnt & (nreq_poison_i | lbuf_poison_i));
    end
  end

  assign nreq_o = '{
          trk: nreq_trk_q,
          addr: nreq_pay.addr,
          part: nreq_pay.part,
          poison: nreq_poison_q
      };
  assign nreq_valid_o = nreq_valid_q;

  // each channel uses only some payload and request fields
  logic unused_fields;
  assign unused_fields = ^{tp_pay, dop_pay, mreq_pay, nreq_pay, tp_pick_full, mreq_pick_full, nreq_pick_full, mreq_gnt, req_i.admit,
                           req_i.port, tp_rsp_i.line_dirty, tp_rsp_i.lost,
                           tp_rsp_i.victim_valid, tp_rsp_i.victim_dirty, tp_rsp_i.victim_poison,
                           tp_rsp_i.ways};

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
  `DORL_ASSERT(one_hit, $onehot0(hit_i))
  `DORL_ASSERT(hit_is_result, hit_evt |-> tp_rsp_valid_i && hit_i[rsp_trk])
  `DORL_ASSERT(fresh_or_pick, !(fresh_ok && dop_move))
  `DORL_ASSERT(fresh_issue_or_pick, !(tp_fresh_try && tp_move))

  // no channel reads the payload of the tracker admitted in the same cycle
  `DORL_ASSERT(tp_pay_not_written, tp_move && adm_valid_i |-> tp_idx != adm_trk_i)
  `DORL_ASSERT(dop_pay_not_written, dop_read && adm_valid_i |-> dop_trk != adm_trk_i)
  `DORL_ASSERT(dop_victim_not_written, dop_read && victim_we |-> dop_trk != tp_rsp_i.trk)
  `DORL_ASSERT(mreq_pay_not_written, mreq_move && adm_valid_i |-> mreq_idx != adm_trk_i)
  `DORL_ASSERT(nreq_pay_not_written, nreq_move && adm_valid_i |-> nreq_idx != adm_trk_i)

endmodule
