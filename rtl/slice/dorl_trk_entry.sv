`include "dorl_assert.svh"

module dorl_trk_entry
  import dorl_pkg::*;
#(
    parameter int unsigned BackoffCycles = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input logic adm_i,
    input line_op_e adm_op_i,
    input logic adm_full_i,
    input logic adm_poison_i,
    input logic [PortW-1:0] adm_port_i,
    input logic adm_issued_i,

    input logic issue_ok_i,
    input logic wake_i,

    output logic tp_fill_want_o,
    output logic tp_replay_want_o,
    output logic tp_lookup_want_o,
    output tp_kind_e tp_kind_o,
    output tag_state_e tp_state_o,
    output logic tp_dirty_o,
    output logic tp_poison_o,
    input logic tp_take_i,
    input logic tp_rsp_valid_i,
    input tp_rsp_t tp_rsp_i,
    input logic merge_load_i,
    input trk_id_t merge_owner_i,
    input logic merge_written_i,
    input logic merge_err_i,
    input logic merge_poison_i,

    output logic dop_want_o,
    output data_op_e dop_kind_o,
    output logic dop_poison_o,
    input logic dop_take_i,
    input logic dop_fresh_i,
    input logic dop_acc_i,
    input logic dop_rsp_i,
    input logic devt_valid_i,
    input ecc_status_e devt_status_i,

    output logic mreq_want_o,
    input logic mreq_take_i,
    input logic fevt_valid_i,
    input fill_status_e fevt_status_i,

    output logic nreq_want_o,
    output logic nreq_poison_o,
    input logic nreq_take_i,
    input logic nevt_valid_i,
    input rsp_status_e nevt_status_i,

    output logic cred_want_o,
    input logic cred_give_i,
    output logic credit_o,
    output logic crsp_want_o,
    output logic lrsp_want_o,
    output rsp_kind_e rsp_kind_o,
    output rsp_status_e rsp_status_o,
    output logic rsp_poison_o,
    input logic crsp_take_i,
    input logic lrsp_take_i,
    input logic rsp_acc_i,

    output logic mrel_want_o,
    output logic notice_want_o,
    output logic drop_want_o,
    input  logic evt_take_i,

    input logic written_evt_valid_i,
    input trk_id_t written_evt_trk_i,
    input logic written_evt_poison_i,
    input logic [1:0] err_evt_valid_i,
    input trk_id_t [1:0] err_evt_trk_i,
    output logic fill_owner_o,
    output logic fill_written_o,
    output logic fill_err_o,
    output logic fill_poison_o,
    output logic fill_written_rise_o,
    output logic [1:0] fill_err_rise_o,

    output logic active_o,
    output logic undecided_o,
    output logic in_pipe_o,
    output logic hold_o,
    output logic write_class_o,
    output logic is_read_o,
    output line_op_e op_o,
    output logic full_o,
    output logic poison_o,
    output logic [PortW-1:0] port_o,
    output logic free_o,
    output logic busy_o,
    output logic vic_live_o,
    output logic [WayW-1:0] way_o
);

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

  localparam int unsigned BackoffW = $clog2(BackoffCycles + 1);

  state_e state_q, state_d;
  line_op_e op_q, op_d;
  logic full_q, full_d;
  logic poison_q, poison_d;
  logic [PortW-1:0] port_q, port_d;
  logic [BackoffW-1:0] backoff_q, backoff_d;
  logic [WayW-1:0] way_q, way_d;
  trk_id_t owner_q, owner_d;
  logic own_valid_q, own_valid_d;
  logic own_written_q, own_written_d;
  logic own_err_q, own_err_d;
  logic own_poison_q, own_poison_d;

  logic vic_pend_q, vic_pend_d;
  logic vic_out_q, vic_out_d;
  logic mreq_pend_q, mreq_pend_d;
  logic fill_wait_q, fill_wait_d;
  logic wr_pend_q, wr_pend_d;
  logic rd_pend_q, rd_pend_d;
  logic rd_tried_q;
  logic in_slot_q, in_slot_d;
  logic slot_wr_q, slot_wr_d;
  logic rsp_slot_q;
  logic rd_out_q, rd_out_d;
  logic tpf_pend_q, tpf_pend_d;
  logic tpu_pend_q, tpu_pend_d;
  logic tp_out_q, tp_out_d;
  logic tp_fill_out_q, tp_fill_out_d;
  logic nreq_pend_q, nreq_pend_d;
  logic nevt_wait_q, nevt_wait_d;
  logic [1:0] dop_out_q, dop_out_d;

  logic rsp_pend_q, rsp_pend_d;
  route_e route_q, route_d;
  rsp_kind_e rsp_kind_q, rsp_kind_d;
  rsp_status_e rsp_status_q, rsp_status_d;
  logic rsp_poison_q, rsp_poison_d;
  logic credit_q, credit_d;

  logic mrel_pend_q, mrel_pend_d;
  logic notice_pend_q, notice_pend_d;
  logic drop_pend_q, drop_pend_d;

  logic busy_q, busy_d;
  logic alloc_q, alloc_d;
  logic lost_q, lost_d;
  logic vic_poison_q, vic_poison_d;
  logic rd_poison_q, rd_poison_d;
  logic wr_poison_q, wr_poison_d;
  tag_state_e fill_state_q, fill_state_d;
  logic fill_dirty_q, fill_dirty_d;
  logic fill_acc_q, fill_acc_d;
  logic fill_written_q, fill_written_d;
  logic fill_err_q, fill_err_d;
  logic fill_bad_q, fill_bad_d;

  logic is_read;
  logic is_write;
  logic is_stash;
  logic is_maint;
  logic drops_marker;
  logic way_ops_done;
  logic access_done;
  logic effect_done;
  logic rsp_ready;
  logic release_now;
  logic tp_evt;
  tp_result_e result;
  logic owner_written;
  logic owner_err;
  logic owner_poison;
  logic fill_failed;
  logic fill_poisoned;

  // op classes
  assign is_read = (op_q == OpRead);
  assign is_write = (op_q == OpWrite) || (op_q == OpStash);
  assign is_stash = (op_q == OpStash);
  assign is_maint = (op_q == OpClean) || (op_q == OpCleanInv) || (op_q == OpInv);
  assign drops_marker = (op_q == OpCleanInv) || (op_q == OpInv);

  assign tp_evt = tp_rsp_valid_i;
  assign result = tp_rsp_i.result;

  // A marked line is never installed for a read, while a partial write installs it poisoned.
  assign fill_failed = (fevt_status_i == FillErr) || (fevt_status_i == FillMarked && !is_write);
  assign fill_poisoned = (fevt_status_i == FillPoison) || (fevt_status_i == FillMarked);

  // owner found in the cycle after the merge result, later changes arrive as events
  assign owner_written = own_written_q || (written_evt_valid_i && written_evt_trk_i == owner_q);
  assign owner_err = own_err_q || (err_evt_valid_i[0] && err_evt_trk_i[0] == owner_q) ||
      (err_evt_valid_i[1] && err_evt_trk_i[1] == owner_q);
  assign owner_poison = own_written_q ? own_poison_q : written_evt_poison_i;

  // progress of the array access
  assign way_ops_done = !(vic_pend_q || mreq_pend_q || fill_wait_q || wr_pend_q || rd_pend_q ||
                          rd_out_q || tpf_pend_q || tpu_pend_q || tp_out_q) && (dop_out_q == '0);
  assign access_done = (state_q == StAccess) && way_ops_done && !nreq_pend_q && !nevt_wait_q;
  assign effect_done = (state_q == StAccess) && !in_slot_q &&
      !(vic_pend_q || mreq_pend_q || fill_wait_q || wr_pend_q || tpf_pend_q || tp_out_q ||
        nreq_pend_q || nevt_wait_q);

  always_comb begin
    rsp_ready = 1'b0;
    if (rsp_pend_q && state_q == StAccess) begin
      unique case (route_q)
        RouteLbuf: rsp_ready = !(fill_wait_q || mreq_pend_q || rd_pend_q || rd_out_q);
        RouteCtl:  rsp_ready = (rsp_kind_q == RspComp) ? effect_done : 1'b1;
        default:   rsp_ready = 1'b0;
      endcase
    end
  end

  assign release_now = access_done && !rsp_pend_q && !rsp_slot_q && !mrel_pend_q &&
                       !notice_pend_q && !drop_pend_q && !credit_q;

  // next state
  always_comb begin
    state_d = state_q;
    op_d = op_q;
    full_d = full_q;
    poison_d = poison_q;
    port_d = port_q;
    backoff_d = backoff_q;
    way_d = way_q;
    owner_d = owner_q;
    own_valid_d = own_valid_q;
    own_written_d = own_written_q;
    own_err_d = own_err_q;
    own_poison_d = own_poison_q;
    vic_pend_d = vic_pend_q;
    vic_out_d = vic_out_q;
    mreq_pend_d = mreq_pend_q;
    fill_wait_d = fill_wait_q;
    wr_pend_d = wr_pend_q;
    rd_pend_d = rd_pend_q;
    rd_out_d = rd_out_q;
    tpf_pend_d = tpf_pend_q;
    tpu_pend_d = tpu_pend_q;
    tp_out_d = tp_out_q;
    tp_fill_out_d = tp_fill_out_q;
    nreq_pend_d = nreq_pend_q;
    nevt_wait_d = nevt_wait_q;
    dop_out_d = dop_out_q;
    rsp_pend_d = rsp_pend_q;
    route_d = route_q;
    rsp_kind_d = rsp_kind_q;
    rsp_status_d = rsp_status_q;
    rsp_poison_d = rsp_poison_q;
    credit_d = credit_q;
    mrel_pend_d = mrel_pend_q;
    notice_pend_d = notice_pend_q;
    drop_pend_d = drop_pend_q;
    busy_d = busy_q;
    alloc_d = alloc_q;
    lost_d = lost_q;
    vic_poison_d = vic_poison_q;
    rd_poison_d = rd_poison_q;
    wr_poison_d = wr_poison_q;
    fill_state_d = fill_state_q;
    fill_dirty_d = fill_dirty_q;
    fill_acc_d = fill_acc_q;
    fill_written_d = fill_written_q;
    fill_err_d = fill_err_q;
    fill_bad_d = fill_bad_q;
    in_slot_d = in_slot_q;
    slot_wr_d = slot_wr_q;

    // waiting for the tag pipeline
    if (state_q == StWait && tp_take_i) begin
      state_d = StLookup;
    end
    if (state_q == StPark) begin
      if (wake_i) begin
        backoff_d = '0;
      end else if (backoff_q != '0) begin
        backoff_d = backoff_q - 1'b1;
      end
      if (tp_take_i) begin
        state_d = StLookup;
      end
    end

    // tag decision
    if (state_q == StLookup && tp_evt) begin
      unique case (result)
        TpHit: begin
          state_d = StAccess;
          busy_d = 1'b1;
          way_d = tp_rsp_i.way;
          rsp_pend_d = 1'b1;
          route_d = RouteCtl;
          rsp_kind_d = RspComp;
          rsp_status_d = StsOk;
          rsp_poison_d = 1'b0;
          if (is_read) begin
            rd_poison_d = tp_rsp_i.line_poison;
            rsp_pend_d  = 1'b0;
            if (dop_fresh_i) begin
              rd_out_d = 1'b1;
              if (!dop_rsp_i) begin
                rsp_pend_d = 1'b1;
                route_d = RouteLbuf;
                rsp_kind_d = RspData;
                rsp_poison_d = tp_rsp_i.line_poison;
              end
            end else begin
              rd_pend_d = 1'b1;
            end
          end else if (is_write) begin
            wr_poison_d = poison_q || (tp_rsp_i.line_poison && !full_q);
            wr_pend_d = !dop_fresh_i;
            notice_pend_d = is_stash;
            // a cached line can still have a marker only while it is poisoned
            mrel_pend_d = full_q && tp_rsp_i.line_poison;
          end else begin
            vic_pend_d   = (op_q != OpInv) && tp_rsp_i.line_dirty;
            vic_poison_d = tp_rsp_i.line_poison;
            mrel_pend_d  = drops_marker;
          end
        end

        TpMerge: begin
          state_d = StMerge;
          busy_d = 1'b1;
          way_d = tp_rsp_i.way;
          own_valid_d = 1'b0;
        end

        TpMissAlloc: begin
          state_d = StAccess;
          busy_d = 1'b1;
          alloc_d = 1'b1;
          way_d = tp_rsp_i.way;
          lost_d = tp_rsp_i.lost;
          vic_pend_d = tp_rsp_i.victim_valid && tp_rsp_i.victim_dirty;
          vic_poison_d = tp_rsp_i.victim_poison;
          fill_dirty_d = is_write;
          rsp_pend_d = 1'b1;
          route_d = RouteCtl;
          rsp_kind_d = RspComp;
          rsp_status_d = StsOk;
          rsp_poison_d = 1'b0;
          if (is_write && full_q) begin
            // full line, no fill
            wr_pend_d = 1'b1;
            wr_poison_d = poison_q;
            tpf_pend_d = 1'b1;
            fill_state_d = TagValid;
            mrel_pend_d = 1'b1;
            notice_pend_d = is_stash;
          end else if (is_read && tp_rsp_i.lost) begin
            tpf_pend_d   = 1'b1;
            fill_state_d = TagInvalid;
            fill_err_d   = 1'b1;
            rsp_kind_d   = RspData;
            rsp_poison_d = 1'b1;
          end else if (is_maint) begin
            tpf_pend_d   = 1'b1;
            fill_state_d = TagInvalid;
            fill_err_d   = 1'b1;
            mrel_pend_d  = drops_marker;
          end else begin
            mreq_pend_d = 1'b1;
            fill_wait_d = 1'b1;
            rsp_pend_d  = 1'b0;
          end
        end

        // a maintenance miss comes back as done
        TpMissNoAlloc, TpDone: begin
          state_d = StAccess;
          rsp_pend_d = 1'b1;
          route_d = RouteCtl;
          rsp_kind_d = RspComp;
          rsp_status_d = StsOk;
          rsp_poison_d = 1'b0;
          if (is_read) begin
            if (tp_rsp_i.lost) begin
              rsp_kind_d   = RspData;
              rsp_poison_d = 1'b1;
            end else begin
              mreq_pend_d = 1'b1;
              fill_wait_d = 1'b1;
              rsp_pend_d  = 1'b0;
            end
          end else if (is_write) begin
            nreq_pend_d = 1'b1;
            nevt_wait_d = 1'b1;
            drop_pend_d = is_stash;
            wr_poison_d = poison_q || (tp_rsp_i.lost && !full_q);
          end else begin
            mrel_pend_d = drops_marker;
          end
        end

        TpPark: begin
          state_d   = StPark;
          backoff_d = BackoffW'(BackoffCycles);
        end

        TpReplay: begin
          state_d   = StPark;
          backoff_d = '0;
        end

        default: ;
      endcase
    end

    // merged read waits for the owner of the fill
    if (merge_load_i) begin
      owner_d = merge_owner_i;
      own_valid_d = 1'b1;
      own_written_d = merge_written_i;
      own_err_d = merge_err_i;
      own_poison_d = merge_poison_i;
    end
    if (state_q == StMerge && own_valid_q) begin
      if (owner_err) begin
        state_d = StAccess;
        rsp_pend_d = 1'b1;
        route_d = RouteCtl;
        rsp_kind_d = RspData;
        rsp_poison_d = 1'b1;
      end else if (owner_written) begin
        state_d = StAccess;
        rd_pend_d = 1'b1;
        rd_poison_d = owner_poison;
      end
    end

    // fill returned
    if (fill_wait_q && fevt_valid_i) begin
      fill_wait_d  = 1'b0;
      rsp_pend_d   = 1'b1;
      rsp_status_d = StsOk;
      if (fill_failed) begin
        route_d = RouteCtl;
        rsp_kind_d = is_read ? RspData : RspComp;
        rsp_status_d = is_read ? StsOk : StsSlvErr;
        rsp_poison_d = is_read;
        if (alloc_q) begin
          tpf_pend_d   = 1'b1;
          fill_state_d = TagInvalid;
          fill_err_d   = 1'b1;
        end
      end else begin
        route_d = is_read ? RouteLbuf : RouteCtl;
        rsp_kind_d = is_read ? RspData : RspComp;
        rsp_poison_d = is_read && fill_poisoned;
        if (alloc_q) begin
          wr_pend_d = 1'b1;
          wr_poison_d = fill_poisoned || (is_write && (poison_q || lost_q));
          tpf_pend_d = 1'b1;
          fill_state_d = TagValid;
          fill_bad_d = fill_poisoned;
          notice_pend_d = is_stash;
        end
      end
    end

    // no-allocate write finished, a whole line written to memory ends any marker of the line
    if (nevt_wait_q && nevt_valid_i) begin
      nevt_wait_d  = 1'b0;
      rsp_status_d = nevt_status_i;
      mrel_pend_d  = full_q && (nevt_status_i == StsOk);
    end

    // issued ops
    if (tp_take_i && state_q == StAccess) begin
      tp_out_d = 1'b1;
      tp_fill_out_d = tpf_pend_q;
      if (tpf_pend_q) begin
        tpf_pend_d = 1'b0;
      end else begin
        tpu_pend_d = 1'b0;
      end
    end
    if (state_q != StLookup && tp_evt && result == TpDone) begin
      tp_out_d = 1'b0;
      if (!tpf_pend_q && !tpu_pend_q) begin
        alloc_d = 1'b0;
      end
    end

    // a fill or update that met a tag error in its set is sent again after the repair
    if (state_q != StLookup && tp_evt && result == TpReplay) begin
      tp_out_d = 1'b0;
      if (tp_fill_out_q) begin
        tpf_pend_d = 1'b1;
      end else begin
        tpu_pend_d = 1'b1;
      end
    end

    // an op sits in the output register until the data unit accepts it
    if (dop_acc_i) begin
      in_slot_d  = 1'b0;
      fill_acc_d = fill_acc_q || (slot_wr_q && alloc_q);
    end
    if (dop_fresh_i) begin
      in_slot_d = 1'b1;
      slot_wr_d = is_write;
    end
    if (dop_take_i) begin
      in_slot_d = 1'b1;
      slot_wr_d = !vic_pend_q && wr_pend_q;
      if (vic_pend_q) begin
        vic_pend_d = 1'b0;
      end else if (wr_pend_q) begin
        wr_pend_d = 1'b0;
      end else begin
        rd_pend_d = 1'b0;
        rd_out_d  = 1'b1;
        if (dop_rsp_i) begin
          credit_d = 1'b0;
        end else begin
          rsp_pend_d = 1'b1;
          route_d = RouteLbuf;
          rsp_kind_d = RspData;
          rsp_poison_d = rd_poison_q;
        end
      end
    end
    dop_out_d = dop_out_q + 2'(dop_take_i || dop_fresh_i) - 2'(devt_valid_i);

    // the victim read counts as live until every op issued with it has reported
    if (dop_take_i && vic_pend_q) begin
      vic_out_d = 1'b1;
    end else if (dop_out_d == '0) begin
      vic_out_d = 1'b0;
    end
    if (devt_valid_i && rd_out_q) begin
      rd_out_d = 1'b0;
      if (devt_status_i == EccUncorrectable) begin
        tpu_pend_d   = 1'b1;
        rsp_poison_d = 1'b1;
      end
    end

    // The data unit reads the line buffer after it has accepted the write, so an allocated line
    // counts as written only at the data event of its write, which also reports a bad buffer word.
    if (fill_acc_q && !fill_written_q && dop_out_d == '0) begin
      fill_written_d = 1'b1;
      if (devt_valid_i && devt_status_i == EccUncorrectable) begin
        fill_bad_d  = 1'b1;
        wr_poison_d = 1'b1;
      end
    end

    // A read-modify-write that met an uncorrectable word has re-encoded it with good check bits,
    // so the line is marked poisoned here. A write hit has no other op that could report.
    if (devt_valid_i && is_write && !alloc_q && devt_status_i == EccUncorrectable) begin
      tpu_pend_d = 1'b1;
    end

    if (mreq_take_i) begin
      mreq_pend_d = 1'b0;
    end
    if (nreq_take_i) begin
      nreq_pend_d = 1'b0;
    end

    // responses and events
    if (cred_give_i) begin
      credit_d = 1'b1;
    end
    if (crsp_take_i || lrsp_take_i) begin
      rsp_pend_d = 1'b0;
      credit_d   = 1'b0;
    end
    if (evt_take_i) begin
      mrel_pend_d   = mrel_pend_d && !mrel_pend_q;
      notice_pend_d = notice_pend_q && !effect_done;
      drop_pend_d   = 1'b0;
    end

    // way no longer in use
    if (busy_q && way_ops_done && state_q == StAccess) begin
      busy_d = 1'b0;
    end

    if (release_now) begin
      state_d = StIdle;
      busy_d  = 1'b0;
      alloc_d = 1'b0;
    end

    // admission
    if (adm_i) begin
      state_d = adm_issued_i ? StLookup : StWait;
      op_d = adm_op_i;
      full_d = adm_full_i;
      poison_d = adm_poison_i;
      port_d = adm_port_i;
      backoff_d = '0;
      vic_pend_d = 1'b0;
      vic_out_d = 1'b0;
      mreq_pend_d = 1'b0;
      fill_wait_d = 1'b0;
      wr_pend_d = 1'b0;
      rd_pend_d = 1'b0;
      rd_out_d = 1'b0;
      tpf_pend_d = 1'b0;
      tpu_pend_d = 1'b0;
      tp_out_d = 1'b0;
      nreq_pend_d = 1'b0;
      nevt_wait_d = 1'b0;
      dop_out_d = '0;
      rsp_pend_d = 1'b0;
      route_d = RouteNone;
      rsp_kind_d = RspComp;
      rsp_status_d = StsOk;
      rsp_poison_d = 1'b0;
      credit_d = 1'b0;
      mrel_pend_d = 1'b0;
      notice_pend_d = 1'b0;
      drop_pend_d = 1'b0;
      busy_d = 1'b0;
      alloc_d = 1'b0;
      lost_d = 1'b0;
      vic_poison_d = 1'b0;
      rd_poison_d = 1'b0;
      wr_poison_d = 1'b0;
      fill_state_d = TagInvalid;
      fill_dirty_d = 1'b0;
      fill_acc_d = 1'b0;
      fill_written_d = 1'b0;
      fill_err_d = 1'b0;
      fill_bad_d = 1'b0;
    end
  end

  // Rises of the fill flags are registered before they are broadcast to merged reads, so the
  // events leave a flop. A failed fill is named by the tag result or by the fill event.
  logic written_rise_q;
  logic [1:0] err_rise_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_rise_q <= 1'b0;
      err_rise_q <= '0;
    end else begin
      written_rise_q <= fill_written_d && !fill_written_q;
      err_rise_q[0] <= fill_err_d && !fill_err_q && tp_evt;
      err_rise_q[1] <= fill_err_d && !fill_err_q && fevt_valid_i;
    end
  end

  // a read op waits one cycle for a response credit before it falls back to the line buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_tried_q <= 1'b0;
      in_slot_q  <= 1'b0;
      slot_wr_q  <= 1'b0;
      rsp_slot_q <= 1'b0;
    end else begin
      if (crsp_take_i || lrsp_take_i) begin
        rsp_slot_q <= 1'b1;
      end else if (rsp_acc_i) begin
        rsp_slot_q <= 1'b0;
      end
      rd_tried_q <= rd_pend_q && !dop_take_i;
      in_slot_q  <= in_slot_d;
      slot_wr_q  <= slot_wr_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      op_q <= OpRead;
      full_q <= 1'b0;
      poison_q <= 1'b0;
      port_q <= '0;
      backoff_q <= '0;
      way_q <= '0;
      owner_q <= '0;
      own_valid_q <= 1'b0;
      own_written_q <= 1'b0;
      own_err_q <= 1'b0;
      own_poison_q <= 1'b0;
      vic_pend_q <= 1'b0;
      vic_out_q <= 1'b0;
      mreq_pend_q <= 1'b0;
      fill_wait_q <= 1'b0;
      wr_pend_q <= 1'b0;
      rd_pend_q <= 1'b0;
      rd_out_q <= 1'b0;
      tpf_pend_q <= 1'b0;
      tpu_pend_q <= 1'b0;
      tp_out_q <= 1'b0;
      tp_fill_out_q <= 1'b0;
      nreq_pend_q <= 1'b0;
      nevt_wait_q <= 1'b0;
      dop_out_q <= '0;
      rsp_pend_q <= 1'b0;
      route_q <= RouteNone;
      rsp_kind_q <= RspComp;
      rsp_status_q <= StsOk;
      rsp_poison_q <= 1'b0;
      credit_q <= 1'b0;
      mrel_pend_q <= 1'b0;
      notice_pend_q <= 1'b0;
      drop_pend_q <= 1'b0;
      busy_q <= 1'b0;
      alloc_q <= 1'b0;
      lost_q <= 1'b0;
      vic_poison_q <= 1'b0;
      rd_poison_q <= 1'b0;
      wr_poison_q <= 1'b0;
      fill_state_q <= TagInvalid;
      fill_dirty_q <= 1'b0;
      fill_acc_q <= 1'b0;
      fill_written_q <= 1'b0;
      fill_err_q <= 1'b0;
      fill_bad_q <= 1'b0;
    end else begin
      state_q <= state_d;
      op_q <= op_d;
      full_q <= full_d;
      poison_q <= poison_d;
      port_q <= port_d;
      backoff_q <= backoff_d;
      way_q <= way_d;
      owner_q <= owner_d;
      own_valid_q <= own_valid_d;
      own_written_q <= own_written_d;
      own_err_q <= own_err_d;
      own_poison_q <= own_poison_d;
      vic_pend_q <= vic_pend_d;
      vic_out_q <= vic_out_d;
      mreq_pend_q <= mreq_pend_d;
      fill_wait_q <= fill_wait_d;
      wr_pend_q <= wr_pend_d;
      rd_pend_q <= rd_pend_d;
      rd_out_q <= rd_out_d;
      tpf_pend_q <= tpf_pend_d;
      tpu_pend_q <= tpu_pend_d;
      tp_out_q <= tp_out_d;
      tp_fill_out_q <= tp_fill_out_d;
      nreq_pend_q <= nreq_pend_d;
      nevt_wait_q <= nevt_wait_d;
      dop_out_q <= dop_out_d;
      rsp_pend_q <= rsp_pend_d;
      route_q <= route_d;
      rsp_kind_q <= rsp_kind_d;
      rsp_status_q <= rsp_status_d;
      rsp_poison_q <= rsp_poison_d;
      credit_q <= credit_d;
      mrel_pend_q <= mrel_pend_d;
      notice_pend_q <= notice_pend_d;
      drop_pend_q <= drop_pend_d;
      busy_q <= busy_d;
      alloc_q <= alloc_d;
      lost_q <= lost_d;
      vic_poison_q <= vic_poison_d;
      rd_poison_q <= rd_poison_d;
      wr_poison_q <= wr_poison_d;
      fill_state_q <= fill_state_d;
      fill_dirty_q <= fill_dirty_d;
      fill_acc_q <= fill_acc_d;
      fill_written_q <= fill_written_d;
      fill_err_q <= fill_err_d;
      fill_bad_q <= fill_bad_d;
    end
  end

  // requests toward the shared channels
  assign tp_lookup_want_o = (state_q == StWait) && issue_ok_i;
  assign tp_replay_want_o = (state_q == StPark) && (backoff_q == '0);
  assign tp_fill_want_o = (state_q == StAccess) && !tp_out_q && !in_slot_q &&
      ((tpf_pend_q && !vic_pend_q && !wr_pend_q && !fill_wait_q &&
        (!fill_acc_q || fill_written_q)) || (tpu_pend_q && !rd_out_q));
  assign tp_kind_o = (state_q != StAccess) ? TpLookup : (tpf_pend_q ? TpFill : TpUpdate);
  assign tp_state_o = tpf_pend_q ? fill_state_q : TagValid;
  assign tp_dirty_o = tpf_pend_q ? fill_dirty_q : 1'b1;
  assign tp_poison_o = (state_q != StAccess) ? poison_q : (tpf_pend_q ? wr_poison_q : 1'b1);

  assign dop_want_o = (state_q == StAccess) &&
      (vic_pend_q || (wr_pend_q && !fill_wait_q) || (rd_pend_q && (credit_q || rd_tried_q)));
  assign dop_kind_o = vic_pend_q ? DoRdVictim : (wr_pend_q ? DoWrLbuf : DoRdRsp);
  assign dop_poison_o = vic_pend_q ? vic_poison_q : (wr_pend_q ? wr_poison_q : rd_poison_q);

  assign mreq_want_o = mreq_pend_q && !vic_pend_q && !in_slot_q;
  assign nreq_want_o = nreq_pend_q;
  assign nreq_poison_o = wr_poison_q;

  assign cred_want_o = !credit_q && (rsp_ready || rd_pend_q);
  assign credit_o = credit_q;
  assign crsp_want_o = credit_q && rsp_ready && (route_q == RouteCtl);
  assign lrsp_want_o = credit_q && rsp_ready && (route_q == RouteLbuf);
  assign rsp_kind_o = rsp_kind_q;
  assign rsp_status_o = rsp_status_q;
  assign rsp_poison_o = rsp_poison_q;

  assign mrel_want_o = mrel_pend_q;
  assign notice_want_o = notice_pend_q && effect_done;
  assign drop_want_o = drop_pend_q;

  assign fill_owner_o = alloc_q;
  assign fill_written_o = fill_written_q;
  assign fill_err_o = fill_err_q;
  assign fill_poison_o = fill_bad_q || lost_q;
  assign fill_written_rise_o = written_rise_q;
  assign fill_err_rise_o = err_rise_q;

  assign active_o = (state_q != StIdle);
  assign undecided_o = (state_q == StWait) || (state_q == StLookup) || (state_q == StPark);
  assign in_pipe_o = (state_q == StLookup);
  assign hold_o = (state_q != StIdle) && !access_done;
  assign write_class_o = !is_read;
  assign is_read_o = is_read;
  assign op_o = op_q;
  assign full_o = full_q;
  assign poison_o = poison_q;
  assign port_o = port_q;
  assign free_o = release_now;
  assign busy_o = busy_q;
  assign vic_live_o = vic_pend_q || vic_out_q;
  assign way_o = way_q;

  // checks
  `DORL_ASSERT(adm_only_when_idle, adm_i |-> state_q == StIdle)
  `DORL_ASSERT(tp_rsp_expected,
               tp_evt |-> state_q == StLookup || (tp_out_q && result inside {TpDone, TpReplay}))
  `DORL_ASSERT(merge_only_reads, tp_evt && state_q == StLookup && result == TpMerge |-> is_read)
  `DORL_ASSERT(owner_after_merge, merge_load_i |-> state_q == StMerge && !own_valid_q)
  `DORL_ASSERT(devt_expected, devt_valid_i |-> dop_out_q != '0)
  `DORL_ASSERT(fevt_expected, fevt_valid_i |-> fill_wait_q && !mreq_pend_q)
  `DORL_ASSERT(nevt_expected, nevt_valid_i |-> nevt_wait_q && !nreq_pend_q)
  `DORL_ASSERT(dop_out_no_wrap, dop_take_i |-> dop_out_q != 2'd3)
  `DORL_ASSERT(one_op_in_slot, dop_take_i || dop_fresh_i |-> !in_slot_q || dop_acc_i)
  `DORL_ASSERT(acc_has_op, dop_acc_i |-> in_slot_q)
  `DORL_ASSERT(acc_has_rsp, rsp_acc_i |-> rsp_slot_q)
  `DORL_ASSERT(credit_used_once, cred_give_i |-> !credit_q)
  `DORL_ASSERT(rsp_take_ready, crsp_take_i || lrsp_take_i |-> rsp_ready && credit_q)
  `DORL_ASSERT(free_without_credit, release_now |-> !credit_q)
  `DORL_ASSERT(free_after_data_events, release_now |-> dop_out_q == '0 && !in_slot_q)

  logic unused_rsp_fields;
  assign unused_rsp_fields = ^{tp_rsp_i.trk, tp_rsp_i.victim_tag, tp_rsp_i.victim_part, tp_rsp_i.ways};

`ifdef DORL_ASSERT_ON
  localparam int unsigned LiveBound = 1 << 20;
  int unsigned live_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_count_q <= 0;
    end else if (state_q == StIdle) begin
      live_count_q <= 0;
    end else begin
      live_count_q <= live_count_q + 1;
    end
  end

  `DORL_ASSERT(freed_in_bound, live_count_q < LiveBound)
`endif

endmodule
