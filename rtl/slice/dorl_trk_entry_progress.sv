module dorl_trk_entry_progress
  import dorl_pkg::*;
  import dorl_trk_entry_pkg::*;
(
    input entry_t q,
    input entry_t decided_i,

    input logic adm_i,
    input line_op_e adm_op_i,
    input logic adm_full_i,
    input logic adm_poison_i,
    input logic [PortW-1:0] adm_port_i,

    input logic tp_take_i,
    input logic tp_rsp_valid_i,
    input tp_result_e tp_result_i,
    input logic hop_sent_i,
    input logic dop_take_i,
    input logic dop_acc_i,
    input logic dop_rsp_i,
    input logic devt_valid_i,
    input ecc_status_e devt_status_i,
    input logic mreq_take_i,
    input logic fevt_valid_i,
    input fill_status_e fevt_status_i,
    input logic fevt_dec_err_i,
    input logic nreq_take_i,
    input logic nevt_valid_i,
    input rsp_status_e nevt_status_i,
    input logic cred_give_i,
    input logic crsp_take_i,
    input logic lrsp_take_i,
    input logic evt_take_i,
    input logic evt_take_mrel_i,
    input logic evt_take_notice_i,
    input logic evt_take_drop_i,

    input logic way_ops_done_i,
    input logic release_now_i,

    output entry_t d_o
);

  logic is_read;
  logic is_write;
  logic is_stash;
  logic keeps_line;

  assign is_read = op_is_read(q.op);
  assign is_write = op_is_write(q.op);
  assign is_stash = q.op == OpStash;
  assign keeps_line = op_keeps_line(q.op);

  logic fill_failed;
  logic fill_poisoned;

  // A marked line is never installed for a read, while a partial write installs it poisoned.
  assign fill_failed   = (fevt_status_i == FillErr) || (fevt_status_i == FillMarked && !is_write);
  assign fill_poisoned = (fevt_status_i == FillPoison) || (fevt_status_i == FillMarked);

  always_comb begin
    entry_t d;
    d = decided_i;

    // fill returned
    if (q.fill_wait && fevt_valid_i) begin
      d.fill_wait  = 1'b0;
      d.rsp_pend   = 1'b1;
      d.rsp_status = StsOk;
      if (fill_failed) begin
        d.route = RouteCtl;
        d.rsp_kind = is_read ? RspData : RspComp;
        d.rsp_status = is_read ? StsOk : (fevt_dec_err_i ? StsDecErr : StsSlvErr);
        d.rsp_poison = is_read;
        if (q.alloc) begin
          d.tpf_pend   = 1'b1;
          d.fill_state = TagInvalid;
          d.fill_err   = 1'b1;
        end
      end else begin
        d.route = is_read ? RouteLbuf : RouteCtl;
        d.rsp_kind = is_read ? RspData : RspComp;
        d.rsp_poison = is_read && fill_poisoned;
        if (q.alloc) begin
          d.wr_pend = 1'b1;
          d.wr_poison = fill_poisoned || (is_write && (q.poison || q.lost));
          d.tpf_pend = 1'b1;
          d.fill_state = TagValid;
          d.fill_bad = fill_poisoned;
          d.notice_pend = is_stash;
        end
      end
    end

    // no-allocate write finished, a whole line written to memory ends any marker of the line
    if (q.nevt_wait && nevt_valid_i) begin
      d.nevt_wait  = 1'b0;
      d.rsp_status = nevt_status_i;
      d.mrel_pend  = q.full && (nevt_status_i == StsOk);
    end

    // issued ops
    if (tp_take_i && q.state == StAccess) begin
      d.tp_out = 1'b1;
      d.tp_fill_out = q.tpf_pend;
      if (q.tpf_pend) begin
        d.tpf_pend = 1'b0;
      end else begin
        d.tpu_pend = 1'b0;
      end
    end
    if (q.state != StLookup && tp_rsp_valid_i && tp_result_i == TpDone) begin
      d.tp_out = 1'b0;
      if (!q.tpf_pend && !q.tpu_pend) begin
        d.alloc = 1'b0;
      end
    end

    // a fill or update that met a tag error in its set is sent again after the repair
    if (q.state != StLookup && tp_rsp_valid_i && tp_result_i == TpReplay) begin
      d.tp_out = 1'b0;
      if (q.tp_fill_out) begin
        d.tpf_pend = 1'b1;
      end else begin
        d.tpu_pend = 1'b1;
      end
    end

    // an op sits in the output register until the data unit accepts it
    if (dop_acc_i) begin
      d.in_slot  = 1'b0;
      d.fill_acc = q.fill_acc || (q.slot_wr && q.alloc);
    end
    if (dop_take_i) begin
      d.in_slot = 1'b1;
      d.slot_wr = !q.vic_pend && q.wr_pend;
      if (q.vic_pend) begin
        d.vic_pend = 1'b0;
      end else if (q.wr_pend) begin
        d.wr_pend = 1'b0;
      end else begin
        d.rd_pend = 1'b0;
        d.rd_out  = 1'b1;
        if (dop_rsp_i) begin
          d.credit = 1'b0;
        end else begin
          d.rsp_pend = 1'b1;
          d.route = RouteLbuf;
          d.rsp_kind = RspData;
          d.rsp_poison = q.rd_poison;
        end
      end
    end
    d.dop_out = q.dop_out + 2'(dop_take_i || hop_sent_i) - 2'(devt_valid_i);

    // the victim read counts as live until every op issued with it has reported
    if (dop_take_i && q.vic_pend) begin
      d.vic_out = 1'b1;
    end else if (d.dop_out == '0) begin
      d.vic_out = 1'b0;
    end
    if (devt_valid_i && q.rd_out) begin
      d.rd_out = 1'b0;
      if (devt_status_i == EccUncorrectable) begin
        d.tpu_pend   = 1'b1;
        d.rsp_poison = 1'b1;
      end
    end

    // The data unit reads the line buffer after it has accepted the write, so an allocated line
    // counts as written only at the data event of its write, which also reports a bad buffer word.
    if (q.fill_acc && !q.fill_written && d.dop_out == '0) begin
      d.fill_written = 1'b1;
      if (devt_valid_i && devt_status_i == EccUncorrectable) begin
        d.fill_bad  = 1'b1;
        d.wr_poison = 1'b1;
      end
    end

    // A read-modify-write that met an uncorrectable word has re-encoded it with good check bits,
    // so the line is marked poisoned here. A write hit has no other op that could report.
    if (devt_valid_i && is_write && !q.alloc && devt_status_i == EccUncorrectable) begin
      d.tpu_pend = 1'b1;
    end

    // A clean keeps its line, so an uncorrectable word found by its read poisons the line unless
    // it was poisoned already. The read is the only data op of a clean.
    if (devt_valid_i && keeps_line && !q.vic_poison && devt_status_i == EccUncorrectable) begin
      d.tpu_pend = 1'b1;
    end

    if (mreq_take_i) begin
      d.mreq_pend = 1'b0;
    end
    if (nreq_take_i) begin
      d.nreq_pend = 1'b0;
    end

    // responses and events
    if (cred_give_i) begin
      d.credit = 1'b1;
    end
    if (crsp_take_i || lrsp_take_i) begin
      d.rsp_pend = 1'b0;
      d.credit   = 1'b0;
    end
    if (evt_take_i && evt_take_mrel_i) begin
      d.mrel_pend = d.mrel_pend && !q.mrel_pend;
    end
    if (evt_take_i && evt_take_notice_i) begin
      d.notice_pend = 1'b0;
    end
    if (evt_take_i && evt_take_drop_i) begin
      d.drop_pend = 1'b0;
    end

    // way no longer in use
    if (q.busy && way_ops_done_i && q.state == StAccess) begin
      d.busy = 1'b0;
    end

    if (release_now_i) begin
      d.state = StIdle;
      d.busy  = 1'b0;
      d.alloc = 1'b0;
    end

    // admission
    if (adm_i) begin
      d.state = StWait;
      d.op = adm_op_i;
      d.full = adm_full_i;
      d.poison = adm_poison_i;
      d.port = adm_port_i;
      d.backoff = '0;
      d.vic_pend = 1'b0;
      d.vic_out = 1'b0;
      d.mreq_pend = 1'b0;
      d.fill_wait = 1'b0;
      d.wr_pend = 1'b0;
      d.rd_pend = 1'b0;
      d.rd_out = 1'b0;
      d.tpf_pend = 1'b0;
      d.tpu_pend = 1'b0;
      d.tp_out = 1'b0;
      d.nreq_pend = 1'b0;
      d.nevt_wait = 1'b0;
      d.dop_out = '0;
      d.rsp_pend = 1'b0;
      d.route = RouteNone;
      d.rsp_kind = RspComp;
      d.rsp_status = StsOk;
      d.rsp_poison = 1'b0;
      d.credit = 1'b0;
      d.mrel_pend = 1'b0;
      d.notice_pend = 1'b0;
      d.drop_pend = 1'b0;
      d.busy = 1'b0;
      d.alloc = 1'b0;
      d.lost = 1'b0;
      d.vic_poison = 1'b0;
      d.rd_poison = 1'b0;
      d.wr_poison = 1'b0;
      d.fill_state = TagInvalid;
      d.fill_dirty = 1'b0;
      d.fill_acc = 1'b0;
      d.fill_written = 1'b0;
      d.fill_err = 1'b0;
      d.fill_bad = 1'b0;
    end
    d_o = d;
  end

  // the progress steps read only some fields of the entry state
  logic unused_state;
  assign unused_state = ^q;

endmodule
