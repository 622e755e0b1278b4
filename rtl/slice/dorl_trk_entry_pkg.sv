package dorl_trk_entry_pkg;
  import dorl_pkg::*;

  localparam int unsigned BackoffCycles = 16;
  localparam int unsigned BackoffW = $clog2(BackoffCycles + 1);

  typedef enum logic [2:0] {
    StIdle,
    StWait,
    StLookup,
    StPark,
    StMerge,
    StAccess
  } state_e;

  typedef enum logic [1:0] {
    RouteNone,
    RouteCtl,
    RouteLbuf
  } route_e;

  // state of one tracker entry
  typedef struct packed {
    state_e state;
    line_op_e op;
    logic full;
    logic poison;
    logic [PortW-1:0] port;
    logic [BackoffW-1:0] backoff;
    logic [WayW-1:0] way;
    trk_id_t owner;
    logic own_valid;
    logic own_written;
    logic own_err;
    logic own_poison;
    logic vic_pend;
    logic vic_out;
    logic mreq_pend;
    logic fill_wait;
    logic wr_pend;
    logic rd_pend;
    logic in_slot;
    logic slot_wr;
    logic rd_out;
    logic tpf_pend;
    logic tpu_pend;
    logic tp_out;
    logic tp_fill_out;
    logic nreq_pend;
    logic nevt_wait;
    logic [1:0] dop_out;
    logic rsp_pend;
    route_e route;
    rsp_kind_e rsp_kind;
    rsp_status_e rsp_status;
    logic rsp_poison;
    logic credit;
    logic mrel_pend;
    logic notice_pend;
    logic drop_pend;
    logic busy;
    logic alloc;
    logic lost;
    logic vic_poison;
    logic rd_poison;
    logic wr_poison;
    tag_state_e fill_state;
    logic fill_dirty;
    logic fill_acc;
    logic fill_written;
    logic fill_err;
    logic fill_bad;
  } entry_t;

  localparam entry_t EntryReset = '{
      state: StIdle,
      op: OpRead,
      full: 1'b0,
      poison: 1'b0,
      port: '0,
      backoff: '0,
      way: '0,
      owner: '0,
      own_valid: 1'b0,
      own_written: 1'b0,
      own_err: 1'b0,
      own_poison: 1'b0,
      vic_pend: 1'b0,
      vic_out: 1'b0,
      mreq_pend: 1'b0,
      fill_wait: 1'b0,
      wr_pend: 1'b0,
      rd_pend: 1'b0,
      in_slot: 1'b0,
      slot_wr: 1'b0,
      rd_out: 1'b0,
      tpf_pend: 1'b0,
      tpu_pend: 1'b0,
      tp_out: 1'b0,
      tp_fill_out: 1'b0,
      nreq_pend: 1'b0,
      nevt_wait: 1'b0,
      dop_out: '0,
      rsp_pend: 1'b0,
      route: RouteNone,
      rsp_kind: RspComp,
      rsp_status: StsOk,
      rsp_poison: 1'b0,
      credit: 1'b0,
      mrel_pend: 1'b0,
      notice_pend: 1'b0,
      drop_pend: 1'b0,
      busy: 1'b0,
      alloc: 1'b0,
      lost: 1'b0,
      vic_poison: 1'b0,
      rd_poison: 1'b0,
      wr_poison: 1'b0,
      fill_state: TagInvalid,
      fill_dirty: 1'b0,
      fill_acc: 1'b0,
      fill_written: 1'b0,
      fill_err: 1'b0,
      fill_bad: 1'b0
  };

  // op classes
  function automatic logic op_is_read(line_op_e op);
    return op == OpRead;
  endfunction

  function automatic logic op_is_write(line_op_e op);
    return op == OpWrite || op == OpStash;
  endfunction

  function automatic logic op_is_maint(line_op_e op);
    return op == OpClean || op == OpCleanInv || op == OpInv;
  endfunction

  // A clean-invalidate releases a marker only with a write-back, because a clean line can carry
  // the marker of its own failed clean.
  function automatic logic op_drops_marker(line_op_e op, logic written);
    return op == OpInv || (op == OpCleanInv && written);
  endfunction

  function automatic logic op_keeps_line(line_op_e op);
    return op == OpClean;
  endfunction

  // progress of one entry, decoded from its state
  typedef struct packed {
    logic way_ops_done;
    logic access_done;
    logic effect_done;
    logic rsp_ready;
    logic release_now;
  } entry_status_t;

  // requests and state flags toward the other tracker units
  typedef struct packed {
    logic tp_fill_want;
    logic tp_replay_want;
    logic tp_wait;
    tp_kind_e tp_kind;
    tag_state_e tp_state;
    logic tp_dirty;
    logic tp_poison;
    logic dop_want;
    data_op_e dop_kind;
    logic dop_poison;
    logic mreq_want;
    logic [NumPorts-1:0] cred_want;
    logic crsp_want;
    logic lrsp_want;
    logic notice_want;
    logic active;
    logic undecided;
    logic in_pipe;
    logic hold;
    logic write_class;
    logic free;
    logic vic_live;
  } entry_out_t;

  function automatic entry_status_t status_of(entry_t s, logic rsp_slot);
    entry_status_t st;
    st.way_ops_done = !(s.vic_pend || s.mreq_pend || s.fill_wait || s.wr_pend || s.rd_pend ||
                        s.rd_out || s.tpf_pend || s.tpu_pend || s.tp_out) && (s.dop_out == '0);
    st.access_done = (s.state == StAccess) && st.way_ops_done && !s.nreq_pend && !s.nevt_wait;
    st.effect_done = (s.state == StAccess) && !s.in_slot &&
        !(s.vic_pend || s.mreq_pend || s.fill_wait || s.wr_pend || s.tpf_pend || s.tp_out ||
          s.nreq_pend || s.nevt_wait);
    st.rsp_ready = 1'b0;
    if (s.rsp_pend && s.state == StAccess) begin
      unique case (s.route)
        RouteLbuf: st.rsp_ready = !(s.fill_wait || s.mreq_pend || s.rd_pend || s.rd_out);
        RouteCtl:  st.rsp_ready = (s.rsp_kind == RspComp) ? st.effect_done : 1'b1;
        default:   st.rsp_ready = 1'b0;
      endcase
    end
    st.release_now = st.access_done && !s.rsp_pend && !rsp_slot && !s.mrel_pend &&
                     !s.notice_pend && !s.drop_pend && !s.credit;
    return st;
  endfunction

  function automatic entry_out_t outputs_of(entry_t s, logic rd_tried, logic rsp_slot);
    entry_status_t st;
    entry_out_t out;
    st = status_of(s, rsp_slot);

    // tag pipeline
    out.tp_wait = s.state == StWait;
    out.tp_replay_want = (s.state == StPark) && (s.backoff == '0);
    out.tp_fill_want = (s.state == StAccess) && !s.tp_out && !s.in_slot &&
        ((s.tpf_pend && !s.vic_pend && !s.wr_pend && !s.fill_wait &&
          (!s.fill_acc || s.fill_written)) || (s.tpu_pend && !s.rd_out));
    out.tp_kind = (s.state != StAccess) ? TpLookup : (s.tpf_pend ? TpFill : TpUpdate);
    out.tp_state = s.tpf_pend ? s.fill_state : TagValid;
    out.tp_dirty = s.tpf_pend ? s.fill_dirty : 1'b1;
    out.tp_poison = (s.state != StAccess) ? s.poison : (s.tpf_pend ? s.wr_poison : 1'b1);

    // data array and memory
    out.dop_want = (s.state == StAccess) &&
        (s.vic_pend || (s.wr_pend && !s.fill_wait) || (s.rd_pend && (s.credit || rd_tried)));
    // a clean reads the line that it keeps with write-back, like a maintenance clean
    if (s.vic_pend) begin
      out.dop_kind = op_keeps_line(s.op) ? DoRdKeep : DoRdVictim;
    end else begin
      out.dop_kind = s.wr_pend ? DoWrLbuf : DoRdRsp;
    end
    // A write op carries the poison of the line as its lookup found it, which is the poison of the
    // line that its read-modify-write reads, not the poison that the write leaves.
    out.dop_poison = s.vic_pend ? s.vic_poison : s.rd_poison;
    out.mreq_want = s.mreq_pend && !s.vic_pend && !s.in_slot;

    // responses and events
    // The credit request is split by port here, so the credit arbiter of each port takes it
    // straight from a flop.
    out.cred_want = '0;
    out.cred_want[s.port] = !s.credit && (st.rsp_ready || s.rd_pend);
    out.crsp_want = s.credit && st.rsp_ready && (s.route == RouteCtl);
    out.lrsp_want = s.credit && st.rsp_ready && (s.route == RouteLbuf);
    out.notice_want = s.notice_pend && st.effect_done;

    // admission and ordering
    out.active = s.state != StIdle;
    out.undecided = (s.state == StWait) || (s.state == StLookup) || (s.state == StPark);
    out.in_pipe = s.state == StLookup;
    // the line stays held until its marker release has left, because a read miss decided
    // earlier could still find the marker
    out.hold = (s.state != StIdle) && (!st.access_done || s.mrel_pend);
    out.write_class = !op_is_read(s.op);
    out.free = st.release_now;
    out.vic_live = s.vic_pend || s.vic_out;
    return out;
  endfunction

  // admission flags of dorl_trk_retry, read by every block that admits
  localparam int unsigned SourceW = PortW + SrcW;

  typedef struct packed {
    logic [NumTrk-1:0] next;
    trk_id_t next_idx;
    logic next_any;
    logic [NumPorts-1:0] port_ok;
    logic pend_any;
    logic [NumTrk-1:0] oldest;
    logic [NumTrk-1:0][SourceW-1:0] rsv_src;
    logic [NumTrk-1:0] rsv_gen;
  } adm_flags_t;

  // a new request takes the next free tracker
  function automatic logic adm_new_of(logic valid, line_op_e op, admit_e admit,
                                      logic [PortW-1:0] port, adm_flags_t flags);
    logic take;
    take = 1'b0;
    if (valid && op != OpRelease) begin
      if (admit == AdmitWait) begin
        take = flags.next_any;
      end else if (admit == AdmitRetry) begin
        take = flags.next_any && flags.port_ok[port] && !flags.pend_any;
      end
    end
    return take;
  endfunction

  // a resend takes the oldest sent reservation of its source and generation
  function automatic logic [NumTrk-1:0] adm_rsv_of(logic valid, line_op_e op, admit_e admit,
                                                   logic [PortW-1:0] port, logic [SrcW-1:0] src,
                                                   logic gen, adm_flags_t flags);
    logic [NumTrk-1:0] take;
    for (int k = 0; k < NumTrk; k++) begin
      take[k] = valid && op != OpRelease && admit == AdmitReserved && flags.oldest[k] &&
          flags.rsv_src[k] == {port, src} && flags.rsv_gen[k] == gen;
    end
    return take;
  endfunction

  // admission of the request in every admitting block
  typedef struct packed {
    logic [NumTrk-1:0] sel;
    logic valid;
    trk_id_t trk;
  } adm_t;

  function automatic adm_t adm_of(logic valid, line_req_t req, adm_flags_t flags);
    logic take_new;
    logic [NumTrk-1:0] take_rsv;
    adm_t adm;
    take_new  = adm_new_of(valid, req.op, req.admit, req.port, flags);
    take_rsv  = adm_rsv_of(valid, req.op, req.admit, req.port, req.src,
                           req.txn[TxnW-1], flags);
    adm.sel   = (take_new ? flags.next : '0) | take_rsv;
    adm.valid = take_new || (|take_rsv);
    adm.trk   = (|take_rsv) ? index_of(take_rsv) : flags.next_idx;
    return adm;
  endfunction

endpackage
