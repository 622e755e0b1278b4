`include "dorl_assert.svh"

module dorl_trk
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,

    input cfg_glb_t cfg_i,
    input logic init_done_i,

    input logic req_valid_i,
    input line_req_t req_i,
    output logic [NumPorts-1:0] acc_trk_o,
    output logic [NumPorts-1:0] acc_rsp_o,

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
    output busy_way_t [NumTrk-1:0] busy_o,

    output logic dop_valid_o,
    output data_op_t dop_o,
    input logic dop_ready_i,
    input logic devt_valid_i,
    input data_evt_t devt_i,

    output logic crsp_valid_o,
    output line_rsp_t crsp_o,
    input logic crsp_ready_i,
    output logic lrsp_req_valid_o,
    output lbuf_rsp_req_t lrsp_req_o,
    input logic lrsp_req_ready_i,
    input logic [NumPorts-1:0] rsp_free_i,

    output logic mreq_valid_o,
    output mem_req_t mreq_o,
    input logic mreq_ready_i,
    input logic fevt_valid_i,
    input fill_evt_t fevt_i,

    output logic nreq_valid_o,
    output nalloc_req_t nreq_o,
    input logic nreq_ready_i,
    input logic nevt_valid_i,
    input nalloc_evt_t nevt_i,
    output logic mrel_valid_o,
    output line_addr_t mrel_o,

    output logic notice_valid_o,
    output notice_t notice_o,
    output logic stash_drop_o,

    output logic rsv_timeout_o,
    output logic [31:0] rsv_timeout_count_o,

    input logic sop_open_valid_i,
    input logic [SopW-1:0] sop_open_slot_i,
    input logic [SetW-1:0] sop_open_set_i,
    input logic [NumSop-1:0] sop_active_i,
    input logic [NumSop-1:0][SetW-1:0] sop_set_i,
    output logic [NumSop-1:0] sop_older_o
);

  localparam int unsigned CredW = $clog2(RspqDepth + 1);
  localparam int unsigned CrspN = NumTrk + NumPorts;

  // per-tracker signals
  logic [NumTrk-1:0] adm_sel;
  logic [NumTrk-1:0] adm_issued;
  logic [NumTrk-1:0] issue_ok;
  logic [NumTrk-1:0] wake;
  logic [NumTrk-1:0] tp_fill_want;
  logic [NumTrk-1:0] tp_replay_want;
  logic [NumTrk-1:0] tp_lookup_want;
  tp_kind_e [NumTrk-1:0] tp_kind;
  tag_state_e [NumTrk-1:0] tp_state;
  logic [NumTrk-1:0] tp_dirty;
  logic [NumTrk-1:0] tp_poison;
  logic [NumTrk-1:0] tp_take;
  logic [NumTrk-1:0] tp_evt;
  logic [NumTrk-1:0] dop_want;
  data_op_e [NumTrk-1:0] dop_kind;
  logic [NumTrk-1:0] dop_poison;
  logic [NumTrk-1:0] dop_take;
  logic [NumTrk-1:0] dop_fresh;
  logic [NumTrk-1:0] dop_acc;
  logic [NumTrk-1:0] devt_sel;
  logic [NumTrk-1:0] mreq_want;
  logic [NumTrk-1:0] mreq_take;
  logic [NumTrk-1:0] fevt_sel;
  logic [NumTrk-1:0] nreq_want;
  logic [NumTrk-1:0] nreq_poison;
  logic [NumTrk-1:0] nreq_take;
  logic [NumTrk-1:0] nevt_sel;
  logic [NumTrk-1:0] cred_want;
  logic [NumTrk-1:0] cred_give;
  logic [NumTrk-1:0] credit;
  logic [NumTrk-1:0] crsp_want;
  logic [NumTrk-1:0] lrsp_want;
  rsp_kind_e [NumTrk-1:0] rsp_kind;
  rsp_status_e [NumTrk-1:0] rsp_status;
  logic [NumTrk-1:0] rsp_poison;
  logic [NumTrk-1:0] crsp_take;
  logic [NumTrk-1:0] lrsp_take;
  logic [NumTrk-1:0] rsp_acc;
  logic [NumTrk-1:0] mrel_want;
  logic [NumTrk-1:0] notice_want;
  logic [NumTrk-1:0] drop_want;
  logic [NumTrk-1:0] evt_take;
  logic [NumTrk-1:0] fill_owner;
  logic [NumTrk-1:0] fill_written;
  logic [NumTrk-1:0] fill_err;
  logic [NumTrk-1:0] fill_poison;
  logic [NumTrk-1:0] fill_written_rise;
  logic [NumTrk-1:0] fill_poison_next;
  logic [NumTrk-1:0] fill_err_rise;
  logic [NumTrk-1:0] active;
  logic [NumTrk-1:0] undecided;
  logic [NumTrk-1:0] vic_live;
  logic [NumTrk-1:0] in_pipe;
  logic [NumTrk-1:0] hold;
  logic [NumTrk-1:0] write_class;
  logic [NumTrk-1:0] is_read;
  line_op_e [NumTrk-1:0] op;
  logic [NumTrk-1:0] full;
  logic [NumTrk-1:0] poison;
  logic [NumTrk-1:0][PortW-1:0] port;
  logic [NumTrk-1:0] free;
  logic [NumTrk-1:0] busy;
  logic [NumTrk-1:0][WayW-1:0] way;
  line_addr_t [NumTrk-1:0] addr;

  // admission
  logic adm_new;
  logic adm_rsv;
  logic adm_valid;
  trk_id_t adm_trk;
  logic adm_clear;
  logic req_write_class;
  logic req_writes_data;
  logic [NumPorts-1:0] ctrl_valid;
  line_rsp_t [NumPorts-1:0] ctrl;
  logic [NumPorts-1:0] ctrl_pop;
  trk_id_t merge_owner;
  logic [NumTrk-1:0] merge_owner_hits;
  logic merge_owner_found;
  logic merge_q;
  trk_id_t merge_trk_q;
  logic [NumTrk-1:0] merge_load;
  logic unused_owner_found;

  assign req_write_class = (req_i.op != OpRead);
  assign req_writes_data = (req_i.op == OpWrite) || (req_i.op == OpStash);

  dorl_trk_retry u_retry (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i(slice_id_i),
      .cfg_i(cfg_i),
      .init_done_i(init_done_i),
      .req_valid_i(req_valid_i),
      .req_op_i(req_i.op),
      .req_admit_i(req_i.admit),
      .req_port_i(req_i.port),
      .req_src_i(req_i.src),
      .req_txn_i(req_i.txn),
      .active_i(active),
      .free_i(free),
      .port_i(port),
      .adm_new_o(adm_new),
      .adm_rsv_o(adm_rsv),
      .adm_trk_o(adm_trk),
      .ctrl_valid_o(ctrl_valid),
      .ctrl_o(ctrl),
      .ctrl_pop_i(ctrl_pop),
      .acc_trk_o(acc_trk_o),
      .acc_rsp_o(acc_rsp_o),
      .rsv_timeout_o(rsv_timeout_o),
      .rsv_timeout_count_o(rsv_timeout_count_o)
  );

  assign adm_valid = adm_new || adm_rsv;

  dorl_trk_adm u_adm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .adm_valid_i(adm_valid),
      .adm_trk_i(adm_trk),
      .adm_addr_i(req_i.addr),
      .adm_write_class_i(req_write_class),
      .adm_clear_o(adm_clear),
      .active_i(active),
      .free_i(free),
      .hold_i(hold),
      .undecided_i(undecided),
      .vic_live_i(vic_live),
      .in_pipe_i(in_pipe),
      .write_class_i(write_class),
      .busy_i(busy),
      .fill_owner_i(fill_owner),
      .way_i(way),
      .addr_o(addr),
      .issue_ok_o(issue_ok),
      .wake_o(wake),
      .merge_valid_i(merge_q),
      .merge_trk_i(merge_trk_q),
      .merge_owner_hits_o(merge_owner_hits),
      .merge_owner_o(merge_owner),
      .merge_owner_found_o(merge_owner_found),
      .sop_open_valid_i(sop_open_valid_i),
      .sop_open_slot_i(sop_open_slot_i),
      .sop_open_set_i(sop_open_set_i),
      .sop_active_i(sop_active_i),
      .sop_set_i(sop_set_i),
      .sop_older_o(sop_older_o)
  );

  // results and data events of set-level steps carry numbers from SopTrkBase up
  logic trk_rsp_valid;

  assign trk_rsp_valid = tp_rsp_valid_i && (32'(tp_rsp_i.trk) < NumTrk);

  // Request and victim fields are written once into a RAM per output channel, and each channel
  // reads its copy with the tracker its arbiter picks. The read data is the payload half of the
  // channel's output register and holds while the channel is stalled.
  trk_pay_t adm_pay;
  trk_victim_t adm_victim;
  logic victim_we;

  assign adm_pay = '{
          addr: req_i.addr,
          part: req_i.part,
          src: req_i.src,
          txn: req_i.txn,
          stash_tgt: req_i.stash_tgt
      };
  assign adm_victim = '{tag: tp_rsp_i.victim_tag, part: tp_rsp_i.victim_part};
  assign victim_we = trk_rsp_valid && (tp_rsp_i.result == TpMissAlloc);

  // data and mask into the line buffer, an empty mask for ops that carry no data
  assign adm_wr_valid_o = adm_valid;
  assign adm_wr_trk_o = adm_trk;
  assign adm_wr_data_o = req_i.data;
  assign adm_wr_mask_o = req_writes_data ? req_i.mask : '0;

  // event routing
  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      adm_sel[n]  = adm_valid && (adm_trk == trk_id_t'(n));
      tp_evt[n]   = trk_rsp_valid && (tp_rsp_i.trk == trk_id_t'(n));
      devt_sel[n] = devt_valid_i && (devt_i.trk == trk_id_t'(n));
      fevt_sel[n] = fevt_valid_i && (fevt_i.trk == trk_id_t'(n));
      nevt_sel[n] = nevt_valid_i && (nevt_i.trk == trk_id_t'(n));
    end
  end

  // The owner of a merged read is looked up in the cycle after the tag result, from registered
  // ordering state, to keep the result's tracker number off the 48-row select.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q <= 1'b0;
      merge_trk_q <= '0;
    end else begin
      merge_q <= trk_rsp_valid && (tp_rsp_i.result == TpMerge) && in_pipe[tp_rsp_i.trk];
      merge_trk_q <= tp_rsp_i.trk;
    end
  end

  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      merge_load[n] = merge_q && (merge_trk_q == trk_id_t'(n));
    end
  end

  // fill progress of owners, sampled once at a merge and broadcast as events after it
  logic merge_written;
  logic merge_err;
  logic merge_poison;
  logic written_evt_q;
  trk_id_t written_evt_trk_q;
  logic written_evt_poison_q;
  logic [1:0] err_evt_q;
  trk_id_t [1:0] err_evt_trk_q;

  assign merge_written = |(merge_owner_hits & fill_written);
  assign merge_err = |(merge_owner_hits & fill_err);
  assign merge_poison = |(merge_owner_hits & fill_poison);

  // a fill counts as written at the data event of its write, which names the owner
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_evt_q <= 1'b0;
      written_evt_trk_q <= '0;
      written_evt_poison_q <= 1'b0;
      err_evt_q <= '0;
      err_evt_trk_q <= '0;
    end else begin
      written_evt_q <= |fill_written_rise;
      written_evt_trk_q <= devt_i.trk;
      written_evt_poison_q <= |(fill_written_rise & fill_poison_next);
      err_evt_q[0] <= |(fill_err_rise & tp_evt);
      err_evt_trk_q[0] <= tp_rsp_i.trk;
      err_evt_q[1] <= |(fill_err_rise & fevt_sel);
      err_evt_trk_q[1] <= fevt_i.trk;
    end
  end

  logic dop_rsp;

  for (genvar n = 0; n < NumTrk; n++) begin : g_entry
    dorl_trk_entry u_entry (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .adm_i(adm_sel[n]),
        .adm_op_i(req_i.op),
        .adm_full_i(&req_i.mask),
        .adm_poison_i(req_i.poison),
        .adm_port_i(req_i.port),
        .adm_issued_i(adm_issued[n]),
        .issue_ok_i(issue_ok[n]),
        .wake_i(wake[n]),
        .tp_fill_want_o(tp_fill_want[n]),
        .tp_replay_want_o(tp_replay_want[n]),
        .tp_lookup_want_o(tp_lookup_want[n]),
        .tp_kind_o(tp_kind[n]),
        .tp_state_o(tp_state[n]),
        .tp_dirty_o(tp_dirty[n]),
        .tp_poison_o(tp_poison[n]),
        .tp_take_i(tp_take[n]),
        .tp_rsp_valid_i(tp_evt[n]),
        .tp_rsp_i(tp_rsp_i),
        .merge_load_i(merge_load[n]),
        .merge_owner_i(merge_owner),
        .merge_written_i(merge_written),
        .merge_err_i(merge_err),
        .merge_poison_i(merge_poison),
        .dop_want_o(dop_want[n]),
        .dop_kind_o(dop_kind[n]),
        .dop_poison_o(dop_poison[n]),
        .dop_take_i(dop_take[n]),
        .dop_fresh_i(dop_fresh[n]),
        .dop_acc_i(dop_acc[n]),
        .dop_rsp_i(dop_rsp),
        .devt_valid_i(devt_sel[n]),
        .devt_status_i(devt_i.status),
        .mreq_want_o(mreq_want[n]),
        .mreq_take_i(mreq_take[n]),
        .fevt_valid_i(fevt_sel[n]),
        .fevt_status_i(fevt_i.status),
        .nreq_want_o(nreq_want[n]),
        .nreq_poison_o(nreq_poison[n]),
        .nreq_take_i(nreq_take[n]),
        .nevt_valid_i(nevt_sel[n]),
        .nevt_status_i(nevt_i.status),
        .cred_want_o(cred_want[n]),
        .cred_give_i(cred_give[n]),
        .credit_o(credit[n]),
        .crsp_want_o(crsp_want[n]),
        .lrsp_want_o(lrsp_want[n]),
        .rsp_kind_o(rsp_kind[n]),
        .rsp_status_o(rsp_status[n]),
        .rsp_poison_o(rsp_poison[n]),
        .crsp_take_i(crsp_take[n]),
        .lrsp_take_i(lrsp_take[n]),
        .rsp_acc_i(rsp_acc[n]),
        .mrel_want_o(mrel_want[n]),
        .notice_want_o(notice_want[n]),
        .drop_want_o(drop_want[n]),
        .evt_take_i(evt_take[n]),
        .written_evt_valid_i(written_evt_q),
        .written_evt_trk_i(written_evt_trk_q),
        .written_evt_poison_i(written_evt_poison_q),
        .err_evt_valid_i(err_evt_q),
        .err_evt_trk_i(err_evt_trk_q),
        .fill_owner_o(fill_owner[n]),
        .fill_written_o(fill_written[n]),
        .fill_err_o(fill_err[n]),
        .fill_poison_o(fill_poison[n]),
        .fill_written_rise_o(fill_written_rise[n]),
        .fill_poison_next_o(fill_poison_next[n]),
        .fill_err_rise_o(fill_err_rise[n]),
        .active_o(active[n]),
        .undecided_o(undecided[n]),
        .in_pipe_o(in_pipe[n]),
        .hold_o(hold[n]),
        .write_class_o(write_class[n]),
        .is_read_o(is_read[n]),
        .op_o(op[n]),
        .full_o(full[n]),
        .poison_o(poison[n]),
        .port_o(port[n]),
        .free_o(free[n]),
        .busy_o(busy[n]),
        .vic_live_o(vic_live[n]),
        .way_o(way[n])
    );
  end

  // busy ways toward the tag pipeline
  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      busy_o[n].valid = busy[n];
      busy_o[n].set   = set_of(addr[n]);
      busy_o[n].way   = way[n];
    end
  end

  // tag requests: fills and updates, then replays, then lookups
  logic tp_valid_q;
  tp_req_t tp_q;
  logic tp_load;
  logic tp_fresh;
  logic tp_fresh_try;
  logic tp_pick;
  logic [NumTrk-1:0] tp_cand;
  logic [NumTrk-1:0] tp_gnt;
  trk_id_t tp_idx;
  logic tp_any;
  tp_req_t tp_next;

  assign tp_load = !tp_valid_q || tp_req_ready_i;
  assign tp_cand = (|tp_fill_want) ? tp_fill_want : ((|tp_replay_want) ? tp_replay_want :
                                                                         tp_lookup_want);
  // the output register loads the admitted request whenever it could issue, and only its valid
  // waits for the late ordering check
  assign tp_fresh_try = tp_load && adm_valid && !(|tp_cand);
  assign tp_fresh = tp_fresh_try && adm_clear;
  assign tp_pick = tp_load && tp_any;

  dorl_rr_arb #(
      .N(NumTrk)
  ) u_tp_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(tp_cand),
      .advance_i(tp_pick),
      .gnt_o(tp_gnt),
      .idx_o(tp_idx),
      .valid_o(tp_any)
  );

  assign tp_take = tp_pick ? tp_gnt : '0;

  always_comb begin
    adm_issued = '0;
    if (tp_fresh) begin
      adm_issued[adm_trk] = 1'b1;
    end
  end

  // a lookup issued in its admission cycle bypasses the payload RAM
  logic tp_fresh_q;
  logic [SetW-1:0] tp_fresh_set_q;
  logic [TagW-1:0] tp_fresh_tag_q;
  logic [PartW-1:0] tp_fresh_part_q;
  trk_pay_t tp_pay;

  // Fields of the granted tracker are gathered with its one-hot grant, which keeps the encoded
  // index and its large fanout off the path into the output register.
  tp_req_t tp_pick_fields;

  always_comb begin
    tp_pick_fields = '0;
    for (int n = 0; n < NumTrk; n++) begin
      if (tp_gnt[n]) begin
        tp_pick_fields.kind = tp_kind_e'(tp_pick_fields.kind | tp_kind[n]);
        tp_pick_fields.op = line_op_e'(tp_pick_fields.op | op[n]);
        tp_pick_fields.full = tp_pick_fields.full | full[n];
        tp_pick_fields.poison = tp_pick_fields.poison | tp_poison[n] |
            (tp_kind[n] == TpFill && lbuf_poison_i[n]);
        tp_pick_fields.way = tp_pick_fields.way | way[n];
        tp_pick_fields.state = tag_state_e'(tp_pick_fields.state | tp_state[n]);
        tp_pick_fields.dirty = tp_pick_fields.dirty | tp_dirty[n];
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
      .we_i(adm_valid),
      .waddr_i(adm_trk),
      .wdata_i(adm_pay),
      .re_i(tp_pick),
      .raddr_i(tp_idx),
      .rdata_o(tp_pay)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_valid_q <= 1'b0;
      tp_fresh_q <= 1'b0;
    end else if (tp_load) begin
      tp_valid_q <= tp_fresh || tp_pick;
      tp_fresh_q <= tp_fresh_try;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tp_fresh_try || tp_pick) begin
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

  // response credits, one counter per port
  logic [NumPorts-1:0][CredW-1:0] credit_q;
  logic [NumPorts-1:0] head_credit_q;
  logic [NumPorts-1:0] fresh_possible;
  logic [NumPorts-1:0] fresh_take;
  logic [NumPorts-1:0] cred_go;
  logic [NumPorts-1:0] head_give;
  logic [NumPorts-1:0][NumTrk:0] cred_cand;
  logic [NumPorts-1:0][NumTrk:0] cred_gnt;
  logic [NumPorts-1:0] cred_any;
  trk_id_t rsp_trk;

  assign rsp_trk = tp_rsp_i.trk;

  for (genvar p = 0; p < NumPorts; p++) begin : g_credit
    logic [$clog2(NumTrk+1)-1:0] unused_idx;

    always_comb begin
      for (int n = 0; n < NumTrk; n++) begin
        cred_cand[p][n] = cred_want[n] && (port[n] == PortW'(p));
      end
      cred_cand[p][NumTrk] = ctrl_valid[p] && !head_credit_q[p];
    end

    dorl_rr_arb #(
        .N(NumTrk + 1)
    ) u_cred_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(cred_cand[p]),
        .advance_i(cred_go[p]),
        .gnt_o(cred_gnt[p]),
        .idx_o(unused_idx),
        .valid_o(cred_any[p])
    );

    // the last credit is kept back when a hit may take it at T3
    assign fresh_possible[p] = trk_rsp_valid && (port[rsp_trk] == PortW'(p));
    assign cred_go[p] = cred_any[p] && (credit_q[p] > CredW'(fresh_possible[p]));
    assign head_give[p] = cred_go[p] && cred_gnt[p][NumTrk];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[p] <= CredW'(RspqDepth);
        head_credit_q[p] <= 1'b0;
      end else begin
        credit_q[p] <= credit_q[p] + CredW'(rsp_free_i[p]) - CredW'(fresh_take[p]) -
                       CredW'(cred_go[p]);
        if (head_give[p]) begin
          head_credit_q[p] <= 1'b1;
        end else if (ctrl_pop[p]) begin
          head_credit_q[p] <= 1'b0;
        end
      end
    end

    `DORL_ASSERT(credit_in_range, credit_q[p] <= CredW'(RspqDepth))
    `DORL_ASSERT(credit_no_underflow, credit_q[p] >= CredW'(fresh_take[p]) + CredW'(cred_go[p]))
    `DORL_ASSERT(credit_no_overflow, rsp_free_i[p] |-> credit_q[p] < CredW'(RspqDepth))
  end

  assign unused_owner_found = merge_owner_found;

  always_comb begin
    cred_give = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (cred_go[p]) begin
        cred_give = cred_give | cred_gnt[p][NumTrk-1:0];
      end
    end
  end

  // data ops, a hit goes out in the cycle after its tag result
  logic dop_valid_q;
  data_op_t dop_q;
  logic dop_load;
  logic hit_evt;
  logic fresh_ok;
  logic fresh_last_q;
  logic dop_pick;
  logic [NumTrk-1:0] dop_gnt;
  trk_id_t dop_idx;
  logic dop_any;
  data_op_t dop_next;
  logic fresh_credit;

  assign dop_load = !dop_valid_q || dop_ready_i;
  assign hit_evt = trk_rsp_valid && (tp_rsp_i.result == TpHit) && in_pipe[rsp_trk] &&
                   (op[rsp_trk] == OpRead || op[rsp_trk] == OpWrite || op[rsp_trk] == OpStash);
  assign fresh_ok = hit_evt && dop_load && !(fresh_last_q && dop_any);
  assign dop_pick = dop_load && !fresh_ok && dop_any;
  assign fresh_credit = (credit_q[port[rsp_trk]] != '0);

  dorl_rr_arb #(
      .N(NumTrk)
  ) u_dop_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(dop_want),
      .advance_i(dop_pick),
      .gnt_o(dop_gnt),
      .idx_o(dop_idx),
      .valid_o(dop_any)
  );

  assign dop_take = dop_pick ? dop_gnt : '0;

  always_comb begin
    dop_acc = '0;
    if (dop_valid_q && dop_ready_i) begin
      dop_acc[dop_q.trk] = 1'b1;
    end
  end

  always_comb begin
    dop_fresh  = '0;
    fresh_take = '0;
    if (fresh_ok) begin
      dop_fresh[rsp_trk] = 1'b1;
      fresh_take[port[rsp_trk]] = is_read[rsp_trk] && fresh_credit;
    end
  end

  logic dop_victim;
  logic dop_victim_q;
  logic dop_read;
  trk_id_t dop_trk;
  trk_pay_t dop_pay;
  trk_victim_t dop_vic;

  // fields of the granted tracker, gathered with its one-hot grant as for tag requests
  data_op_e dop_pick_op;
  logic [WayW-1:0] dop_pick_way;
  logic dop_pick_poison;
  logic [PortW-1:0] dop_pick_port;
  logic dop_pick_rsp;
  logic dop_pick_victim;

  always_comb begin
    dop_pick_op = DoRdRsp;
    dop_pick_way = '0;
    dop_pick_poison = 1'b0;
    dop_pick_port = '0;
    dop_pick_rsp = 1'b0;
    dop_pick_victim = 1'b0;
    for (int n = 0; n < NumTrk; n++) begin
      if (dop_gnt[n]) begin
        dop_pick_op = data_op_e'(dop_pick_op | ((dop_kind[n] == DoRdRsp && !credit[n]) ?
                                                DoRdLbuf : dop_kind[n]));
        dop_pick_way = dop_pick_way | way[n];
        dop_pick_poison = dop_pick_poison | dop_poison[n] |
            (dop_kind[n] == DoWrLbuf && lbuf_poison_i[n]);
        dop_pick_port = dop_pick_port | port[n];
        dop_pick_rsp = dop_pick_rsp | (dop_kind[n] == DoRdRsp && credit[n]);
        // a victim address is rebuilt from its tag, a dirty maintenance hit writes its own line
        dop_pick_victim = dop_pick_victim | (dop_kind[n] == DoRdVictim &&
            (op[n] == OpRead || op[n] == OpWrite || op[n] == OpStash));
      end
    end
  end

  always_comb begin
    dop_next = '0;
    dop_rsp = 1'b0;
    dop_victim = 1'b0;
    if (fresh_ok) begin
      dop_rsp = is_read[rsp_trk] && fresh_credit;
      dop_next.op = is_read[rsp_trk] ? (fresh_credit ? DoRdRsp : DoRdLbuf) : DoWrLbuf;
      dop_next.trk = rsp_trk;
      dop_next.way = tp_rsp_i.way;
      dop_next.poison = is_read[rsp_trk] ? tp_rsp_i.line_poison :
          (poison[rsp_trk] || (tp_rsp_i.line_poison && !full[rsp_trk]));
      dop_next.port = port[rsp_trk];
    end else begin
      dop_next.op = dop_pick_op;
      dop_next.trk = dop_idx;
      dop_next.way = dop_pick_way;
      dop_next.poison = dop_pick_poison;
      dop_next.port = dop_pick_port;
      dop_rsp = dop_pick_rsp;
      dop_victim = dop_pick_victim;
    end
  end

  assign dop_read = dop_load && (fresh_ok || dop_pick);
  assign dop_trk  = fresh_ok ? rsp_trk : dop_idx;

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_dop (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid),
      .waddr_i(adm_trk),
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
      dop_valid_q  <= fresh_ok || dop_pick;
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

  // control responses: queued refusals and grants per port, and tracker responses
  logic crsp_valid_q;
  line_rsp_t crsp_q;
  logic crsp_from_trk_q;
  trk_id_t crsp_trk_q;
  logic crsp_load;
  logic crsp_pick;
  logic [CrspN-1:0] crsp_cand;
  logic [CrspN-1:0] crsp_gnt;
  logic [$clog2(CrspN)-1:0] crsp_idx;
  logic crsp_any;
  line_rsp_t crsp_next;
  trk_id_t crsp_trk;

  assign crsp_load = !crsp_valid_q || crsp_ready_i;
  assign crsp_cand = {ctrl_valid & head_credit_q, crsp_want};
  assign crsp_pick = crsp_load && crsp_any;
  assign crsp_trk  = trk_id_t'(crsp_idx);

  dorl_rr_arb #(
      .N(CrspN)
  ) u_crsp_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(crsp_cand),
      .advance_i(crsp_pick),
      .gnt_o(crsp_gnt),
      .idx_o(crsp_idx),
      .valid_o(crsp_any)
  );

  assign crsp_take = crsp_pick ? crsp_gnt[NumTrk-1:0] : '0;
  assign ctrl_pop  = crsp_pick ? crsp_gnt[CrspN-1:NumTrk] : '0;

  logic crsp_from_trk;
  trk_pay_t crsp_pay;

  assign crsp_from_trk = (32'(crsp_idx) < NumTrk);

  always_comb begin
    if (!crsp_from_trk) begin
      crsp_next = ctrl[PortW'(32'(crsp_idx)-NumTrk)];
    end else begin
      crsp_next = '0;
      crsp_next.kind = rsp_kind[crsp_trk];
      crsp_next.status = rsp_status[crsp_trk];
      crsp_next.poison = rsp_poison[crsp_trk];
      crsp_next.port = port[crsp_trk];
      crsp_next.slice = slice_id_i;
    end
  end

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_crsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid),
      .waddr_i(adm_trk),
      .wdata_i(adm_pay),
      .re_i(crsp_pick && crsp_from_trk),
      .raddr_i(crsp_trk),
      .rdata_o(crsp_pay)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crsp_valid_q <= 1'b0;
      crsp_from_trk_q <= 1'b0;
      crsp_trk_q <= '0;
    end else if (crsp_load) begin
      crsp_valid_q <= crsp_pick;
      crsp_from_trk_q <= crsp_pick && crsp_from_trk;
      crsp_trk_q <= crsp_trk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (crsp_pick) begin
      crsp_q <= crsp_next;
    end
  end


  always_comb begin
    crsp_o = crsp_q;
    if (crsp_from_trk_q) begin
      crsp_o.src = crsp_pay.src;
      crsp_o.txn = crsp_pay.txn;
    end
  end

  assign crsp_valid_o = crsp_valid_q;

  // responses from the line buffer
  logic lrsp_valid_q;
  lbuf_rsp_req_t lrsp_q;
  logic lrsp_load;
  logic lrsp_pick;
  logic [NumTrk-1:0] lrsp_gnt;
  trk_id_t lrsp_idx;
  logic lrsp_any;

  assign lrsp_load = !lrsp_valid_q || lrsp_req_ready_i;
  assign lrsp_pick = lrsp_load && lrsp_any;

  dorl_rr_arb #(
      .N(NumTrk)
  ) u_lrsp_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(lrsp_want),
      .advance_i(lrsp_pick),
      .gnt_o(lrsp_gnt),
      .idx_o(lrsp_idx),
      .valid_o(lrsp_any)
  );

  assign lrsp_take = lrsp_pick ? lrsp_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lrsp_valid_q <= 1'b0;
    end else if (lrsp_load) begin
      lrsp_valid_q <= lrsp_pick;
    end
  end

  trk_pay_t lrsp_pay;

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_lrsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid),
      .waddr_i(adm_trk),
      .wdata_i(adm_pay),
      .re_i(lrsp_pick),
      .raddr_i(lrsp_idx),
      .rdata_o(lrsp_pay)
  );

  always_ff @(posedge clk_i) begin
    if (lrsp_pick) begin
      lrsp_q <= '{
          trk: lrsp_idx,
          port: port[lrsp_idx],
          src: '0,
          txn: '0,
          poison: rsp_poison[lrsp_idx]
      };
    end
  end

  always_comb begin
    lrsp_req_o = lrsp_q;
    lrsp_req_o.src = lrsp_pay.src;
    lrsp_req_o.txn = lrsp_pay.txn;
  end

  assign lrsp_req_valid_o = lrsp_valid_q;

  // a tracker stays allocated until its response has left the output register
  always_comb begin
    rsp_acc = '0;
    if (crsp_valid_q && crsp_ready_i && crsp_from_trk_q) begin
      rsp_acc[crsp_trk_q] = 1'b1;
    end
    if (lrsp_valid_q && lrsp_req_ready_i) begin
      rsp_acc[lrsp_q.trk] = 1'b1;
    end
  end

  // memory reads
  logic mreq_valid_q;
  logic mreq_load;
  logic mreq_pick;
  logic [NumTrk-1:0] mreq_gnt;
  trk_id_t mreq_idx;
  logic mreq_any;

  assign mreq_load = !mreq_valid_q || mreq_ready_i;
  assign mreq_pick = mreq_load && mreq_any;

  dorl_rr_arb #(
      .N(NumTrk)
  ) u_mreq_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(mreq_want),
      .advance_i(mreq_pick),
      .gnt_o(mreq_gnt),
      .idx_o(mreq_idx),
      .valid_o(mreq_any)
  );

  assign mreq_take = mreq_pick ? mreq_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mreq_valid_q <= 1'b0;
    end else if (mreq_load) begin
      mreq_valid_q <= mreq_pick;
    end
  end

  trk_id_t  mreq_trk_q;
  trk_pay_t mreq_pay;

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_mreq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid),
      .waddr_i(adm_trk),
      .wdata_i(adm_pay),
      .re_i(mreq_pick),
      .raddr_i(mreq_idx),
      .rdata_o(mreq_pay)
  );

  always_ff @(posedge clk_i) begin
    if (mreq_pick) begin
      mreq_trk_q <= mreq_idx;
    end
  end

  assign mreq_o = '{trk: mreq_trk_q, addr: mreq_pay.addr, part: mreq_pay.part};
  assign mreq_valid_o = mreq_valid_q;

  // no-allocate writes
  logic nreq_valid_q;
  logic nreq_load;
  logic nreq_pick;
  logic [NumTrk-1:0] nreq_gnt;
  trk_id_t nreq_idx;
  logic nreq_any;

  assign nreq_load = !nreq_valid_q || nreq_ready_i;
  assign nreq_pick = nreq_load && nreq_any;

  dorl_rr_arb #(
      .N(NumTrk)
  ) u_nreq_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(nreq_want),
      .advance_i(nreq_pick),
      .gnt_o(nreq_gnt),
      .idx_o(nreq_idx),
      .valid_o(nreq_any)
  );

  assign nreq_take = nreq_pick ? nreq_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nreq_valid_q <= 1'b0;
    end else if (nreq_load) begin
      nreq_valid_q <= nreq_pick;
    end
  end

  trk_id_t nreq_trk_q;
  logic nreq_poison_q;
  trk_pay_t nreq_pay;

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_nreq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid),
      .waddr_i(adm_trk),
      .wdata_i(adm_pay),
      .re_i(nreq_pick),
      .raddr_i(nreq_idx),
      .rdata_o(nreq_pay)
  );

  always_ff @(posedge clk_i) begin
    if (nreq_pick) begin
      nreq_trk_q <= nreq_idx;
      nreq_poison_q <= nreq_poison[nreq_idx] || lbuf_poison_i[nreq_idx];
    end
  end

  assign nreq_o = '{
          trk: nreq_trk_q,
          addr: nreq_pay.addr,
          part: nreq_pay.part,
          poison: nreq_poison_q
      };
  assign nreq_valid_o = nreq_valid_q;

  // marker releases, stash notices and drops, one tracker per cycle
  logic [NumTrk-1:0] evt_want;
  logic [NumTrk-1:0] evt_gnt;
  trk_id_t evt_idx;
  logic evt_any;
  logic mrel_valid_q;
  logic notice_valid_q;
  logic drop_q;
  trk_pay_t evt_pay;

  assign evt_want = mrel_want | notice_want | drop_want;

  dorl_rr_arb #(
      .N(NumTrk)
  ) u_evt_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(evt_want),
      .advance_i(evt_any),
      .gnt_o(evt_gnt),
      .idx_o(evt_idx),
      .valid_o(evt_any)
  );

  assign evt_take = evt_any ? evt_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrel_valid_q <= 1'b0;
      notice_valid_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      mrel_valid_q <= evt_any && mrel_want[evt_idx];
      notice_valid_q <= evt_any && notice_want[evt_idx];
      drop_q <= evt_any && drop_want[evt_idx];
    end
  end

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_evt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_valid),
      .waddr_i(adm_trk),
      .wdata_i(adm_pay),
      .re_i(evt_any),
      .raddr_i(evt_idx),
      .rdata_o(evt_pay)
  );

  assign mrel_valid_o = mrel_valid_q;
  assign mrel_o = evt_pay.addr;
  assign notice_valid_o = notice_valid_q;
  assign notice_o = '{tgt: evt_pay.stash_tgt, addr: evt_pay.addr, part: evt_pay.part};
  assign stash_drop_o = drop_q;

  // each channel uses only some payload fields
  logic unused_pay;
  assign unused_pay = ^{tp_pay, dop_pay, crsp_pay, lrsp_pay, mreq_pay, nreq_pay, evt_pay};

  // checks
  `DORL_ASSERT_KNOWN(tp_req_valid_known, tp_req_valid_o)
  `DORL_ASSERT_KNOWN(dop_valid_known, dop_valid_o)
  `DORL_ASSERT_KNOWN(crsp_valid_known, crsp_valid_o)
  `DORL_ASSERT_KNOWN(lrsp_req_valid_known, lrsp_req_valid_o)
  `DORL_ASSERT_KNOWN(mreq_valid_known, mreq_valid_o)
  `DORL_ASSERT_KNOWN(nreq_valid_known, nreq_valid_o)
  `DORL_ASSERT_KNOWN(tp_rsp_valid_known, tp_rsp_valid_i)
  `DORL_ASSERT_KNOWN(devt_valid_known, devt_valid_i)
  `DORL_ASSERT_KNOWN(fevt_valid_known, fevt_valid_i)
  `DORL_ASSERT_KNOWN(nevt_valid_known, nevt_valid_i)
  `DORL_ASSERT_KNOWN(req_valid_known, req_valid_i)
  `DORL_ASSERT(tp_req_held, tp_req_valid_o && !tp_req_ready_i |=> tp_req_valid_o && $stable
                            (tp_req_o))
  `DORL_ASSERT(dop_held, dop_valid_o && !dop_ready_i |=> dop_valid_o && $stable(dop_o))
  `DORL_ASSERT(crsp_held, crsp_valid_o && !crsp_ready_i |=> crsp_valid_o && $stable(crsp_o))
  `DORL_ASSERT(lrsp_req_held, lrsp_req_valid_o && !lrsp_req_ready_i |=> lrsp_req_valid_o && $stable
                              (lrsp_req_o))
  `DORL_ASSERT(mreq_held, mreq_valid_o && !mreq_ready_i |=> mreq_valid_o && $stable(mreq_o))
  `DORL_ASSERT(nreq_held, nreq_valid_o && !nreq_ready_i |=> nreq_valid_o && $stable(nreq_o))
  `DORL_ASSERT(merge_has_owner, merge_q |-> merge_owner_found)
  `DORL_ASSERT(no_request_before_init, req_valid_i |-> init_done_i)

  // no channel reads the payload of the tracker admitted in the same cycle
  `DORL_ASSERT(tp_pay_not_written, tp_pick && adm_valid |-> tp_idx != adm_trk)
  `DORL_ASSERT(dop_pay_not_written, dop_read && adm_valid |-> dop_trk != adm_trk)
  `DORL_ASSERT(dop_victim_not_written, dop_read && victim_we |-> dop_trk != tp_rsp_i.trk)
  `DORL_ASSERT(crsp_pay_not_written,
               crsp_pick && crsp_from_trk && adm_valid |-> crsp_trk != adm_trk)
  `DORL_ASSERT(lrsp_pay_not_written, lrsp_pick && adm_valid |-> lrsp_idx != adm_trk)
  `DORL_ASSERT(mreq_pay_not_written, mreq_pick && adm_valid |-> mreq_idx != adm_trk)
  `DORL_ASSERT(nreq_pay_not_written, nreq_pick && adm_valid |-> nreq_idx != adm_trk)
  `DORL_ASSERT(evt_pay_not_written, evt_any && adm_valid |-> evt_idx != adm_trk)

`ifdef DORL_ASSERT_ON
  logic busy_clash;

  // two trackers share a busy way only when both read it
  always_comb begin
    busy_clash = 1'b0;
    for (int a = 0; a < NumTrk; a++) begin
      for (int b = a + 1; b < NumTrk; b++) begin
        if (busy[a] && busy[b] && way[a] == way[b] && set_of(
                addr[a]
            ) == set_of(
                addr[b]
            ) && !(is_read[a] && is_read[b])) begin
          busy_clash = 1'b1;
        end
      end
    end
  end

  `DORL_ASSERT(busy_ways_disjoint, !busy_clash)

  // no memory read or no-allocate write of a line whose victim data is still on its way
  logic mreq_vic_clash;
  logic nreq_vic_clash;
  logic [NumTrk-1:0][SetW-1:0] vic_set;
  logic [NumTrk-1:0][TagW-1:0] vic_tag;
  logic [SetW+TagW-1:0] mreq_line;
  logic [SetW+TagW-1:0] nreq_line;
  logic [NumTrk-1:0][TagW-1:0] vtag_q;

  always_ff @(posedge clk_i) begin
    if (victim_we) begin
      vtag_q[tp_rsp_i.trk] <= tp_rsp_i.victim_tag;
    end
  end

  // every line of the slice is named by its set and tag alone
  assign mreq_line = {set_of(mreq_o.addr), tag_of(mreq_o.addr)};
  assign nreq_line = {set_of(nreq_o.addr), tag_of(nreq_o.addr)};

  always_comb begin
    mreq_vic_clash = 1'b0;
    nreq_vic_clash = 1'b0;
    for (int n = 0; n < NumTrk; n++) begin
      vic_set[n] = set_of(addr[n]);
      vic_tag[n] = fill_owner[n] ? vtag_q[n] : tag_of(addr[n]);
      if (vic_live[n] && {vic_set[n], vic_tag[n]} == mreq_line) begin
        mreq_vic_clash = 1'b1;
      end
      if (vic_live[n] && {vic_set[n], vic_tag[n]} == nreq_line) begin
        nreq_vic_clash = 1'b1;
      end
    end
  end

  `DORL_ASSERT(mreq_after_victim, mreq_valid_o && mreq_ready_i |-> !mreq_vic_clash)
  `DORL_ASSERT(nreq_after_victim, nreq_valid_o && nreq_ready_i |-> !nreq_vic_clash)
`endif

endmodule
