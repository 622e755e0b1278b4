`include "dorl_assert.svh"

module dorl_trk_retry
  import dorl_pkg::*;
#(
    parameter int unsigned CtrlDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,

    input cfg_glb_t cfg_i,
    input logic init_done_i,

    input logic req_valid_i,
    input line_op_e req_op_i,
    input admit_e req_admit_i,
    input logic [PortW-1:0] req_port_i,
    input logic [SrcW-1:0] req_src_i,
    input logic [TxnW-1:0] req_txn_i,

    input logic [NumTrk-1:0] active_i,
    input logic [NumTrk-1:0] free_i,
    input logic [NumTrk-1:0][PortW-1:0] port_i,

    output logic adm_valid_o,
    output trk_id_t adm_trk_o,

    output logic [NumPorts-1:0] ctrl_valid_o,
    output line_rsp_t [NumPorts-1:0] ctrl_o,
    input logic [NumPorts-1:0] ctrl_pop_i,

    output logic [NumPorts-1:0] acc_trk_o,
    output logic [NumPorts-1:0] acc_rsp_o,

    output logic rsv_timeout_o,
    output logic [31:0] rsv_timeout_count_o
);

  localparam int unsigned SrcIdxW = PortW + SrcW;
  localparam int unsigned CtrlPtrW = $clog2(CtrlDepth);
  localparam int unsigned CtrlCntW = $clog2(CtrlDepth + 1);
  localparam int unsigned RoomW = CtrlCntW + 1;
  localparam int unsigned CntW = TrkW + 1;
  localparam int unsigned PendW = 8;
  localparam int unsigned StampW = 17;
  localparam int unsigned SweepLast = NumTrk - 1;

  typedef struct packed {
    rsp_kind_e kind;
    rsp_status_e status;
    logic [SrcW-1:0] src;
    logic [TxnW-1:0] txn;
    trk_id_t trk;
  } ctrl_entry_t;

  // reservations
  logic [NumTrk-1:0] rsv_q;
  logic [NumTrk-1:0][SrcIdxW-1:0] rsv_src_q;
  logic [NumTrk-1:0] rsv_armed_q;
  logic [NumTrk-1:0][CntW-1:0] rsv_rank_q;
  logic [NumSrc-1:0][CntW-1:0] rsv_count_q;
  logic rsv_timeout_q;
  logic [31:0] rsv_timeout_count_q;

  // tracker count flags, registered in dorl_trk_count
  logic [3:0] free_ge_q;
  logic [NumPorts-1:0][3:0] port_lt_q;

  // pending grants and control queues
  logic [NumSrc-1:0][PendW-1:0] pend_q;
  ctrl_entry_t [NumPorts-1:0][CtrlDepth-1:0] ctrl_q;
  logic [NumPorts-1:0][CtrlPtrW-1:0] ctrl_head_q;
  logic [NumPorts-1:0][CtrlCntW-1:0] ctrl_count_q;
  logic [NumPorts-1:0] acc_trk_q;
  logic [NumPorts-1:0] acc_rsp_q;

  logic [SrcIdxW-1:0] req_source;
  logic [NumTrk-1:0] free_vec;
  logic [NumTrk-1:0] rsv_match;
  logic [NumTrk-1:0] rsv_oldest;
  logic [NumTrk-1:0] rsv_clear;
  trk_id_t oldest_idx;
  trk_id_t free_low;
  trk_id_t free_high;
  logic free_any;
  logic [NumSrc-1:0] pend_nz;
  logic pend_any;
  logic port_ok;

  logic is_release;
  logic adm_new;
  logic adm_rsv;
  logic rel_rsv;
  logic use_rsv;
  logic refuse_retry;
  logic refuse_err;
  logic [NumPorts-1:0] refuse_push;
  logic [NumPorts-1:0] adm_port;

  logic [NumSrc-1:0] grant_elig;
  logic [NumSrc-1:0] grant_onehot;
  logic [$clog2(NumSrc)-1:0] grant_src;
  logic grant_any;
  logic grant_go;
  logic grant_free_ok;
  logic [PortW-1:0] grant_port;
  logic [NumPorts-1:0] grant_push;
  logic [NumPorts-1:0] grant_port_ok;
  logic [NumPorts-1:0][RoomW-1:0] ctrl_room;

  // the time-out takes effect a cycle late, like the limit in the count flags
  logic [15:0] timeout_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_limit_q <= 16'(RsvTimeoutDefault);
    end else begin
      timeout_limit_q <= cfg_i.rsv_timeout;
    end
  end

`ifdef DORL_ASSERT_ON
  logic [TrkW:0] trk_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_limit_q <= (TrkW + 1)'(TrkLimitDefault);
    end else begin
      trk_limit_q <= cfg_i.trk_limit;
    end
  end
`endif

  assign req_source = {req_port_i, req_src_i};
  assign free_vec   = ~active_i & ~rsv_q;
  assign free_any   = free_ge_q[0];

  // tracker number of a one-hot vector, an OR tree rather than a priority chain
  function automatic trk_id_t index_of(logic [NumTrk-1:0] onehot);
    trk_id_t index;
    index = '0;
    for (int k = 0; k < NumTrk; k++) begin
      index = index | (onehot[k] ? trk_id_t'(k) : '0);
    end
    return index;
  endfunction

  // lowest free tracker for admission, highest for a grant
  logic [NumTrk-1:0] free_below;
  logic [NumTrk-1:0] free_above;

  always_comb begin
    free_below[0] = 1'b0;
    free_above[NumTrk-1] = 1'b0;
    for (int k = 1; k < NumTrk; k++) begin
      free_below[k] = |(free_vec & ((NumTrk'(1) << k) - 1'b1));
      free_above[NumTrk-1-k] = |(free_vec & ~((NumTrk'(1) << (NumTrk - k)) - 1'b1));
    end
    free_low  = index_of(free_vec & ~free_below);
    free_high = index_of(free_vec & ~free_above);
  end

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      pend_nz[s] = (pend_q[s] != '0);
    end
  end

  // per-port limit flags come from registered counts, the request only selects one
  logic [NumPorts-1:0] below_limit;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      below_limit[p] = port_lt_q[p][0];
    end
  end

  assign pend_any = |pend_nz;
  assign port_ok  = below_limit[req_port_i];

  // Whether the source holds a reservation comes from its registered count, so the decision
  // does not wait for the compare against every reservation.
  logic [NumSrc-1:0] src_has_rsv;
  logic req_has_rsv;

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      src_has_rsv[s] = (rsv_count_q[s] != '0);
    end
  end

  assign req_has_rsv = src_has_rsv[req_source];

  // oldest reservation of the requesting source has rank zero
  always_comb begin
    for (int k = 0; k < NumTrk; k++) begin
      rsv_match[k]  = rsv_q[k] && (rsv_src_q[k] == req_source);
      rsv_oldest[k] = rsv_match[k] && (rsv_rank_q[k] == '0);
    end
  end

  assign oldest_idx = index_of(rsv_oldest);

  // admission decision
  assign is_release = (req_op_i == OpRelease);

  always_comb begin
    adm_new = 1'b0;
    adm_rsv = 1'b0;
    rel_rsv = 1'b0;
    refuse_retry = 1'b0;
    refuse_err = 1'b0;
    if (req_valid_i) begin
      if (is_release) begin
        rel_rsv = req_has_rsv;
      end else begin
        unique case (req_admit_i)
          AdmitReserved: begin
            adm_rsv = req_has_rsv;
            refuse_err = !req_has_rsv;
          end
          AdmitRetry: begin
            adm_new = free_any && port_ok && !pend_any;
            refuse_retry = !adm_new;
          end
          default: begin
            adm_new = free_any;
          end
        endcase
      end
    end
  end

  assign use_rsv   = adm_rsv || rel_rsv;
  assign adm_valid_o = adm_new || adm_rsv;
  assign adm_trk_o = adm_rsv ? oldest_idx : free_low;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      adm_port[p] = adm_new && (req_port_i == PortW'(p));
      refuse_push[p] = (refuse_retry || refuse_err) && (req_port_i == PortW'(p));
      ctrl_room[p] = RoomW'(CtrlDepth) - RoomW'(ctrl_count_q[p]);
    end
  end

  // The arbiter picks among sources that are eligible by registered counts alone, and its pick
  // is registered. This cycle's admission or refusal can still take the last slot of the picked
  // port, and then the pick is dropped and the source waits for its next turn.
  logic [NumPorts-1:0] port_room_idle;
  logic [NumPorts-1:0] port_room_adm;
  logic [NumPorts-1:0] queue_room_idle;
  logic [NumPorts-1:0] queue_room_refused;
  logic free_room_idle;
  logic free_room_adm;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_room_idle[p] = acc_trk_q[p] ? port_lt_q[p][1] : port_lt_q[p][0];
      port_room_adm[p] = acc_trk_q[p] ? port_lt_q[p][2] : port_lt_q[p][1];
      queue_room_idle[p] = ctrl_room[p] >= RoomW'(acc_rsp_q[p]) + 1'b1;
      queue_room_refused[p] = ctrl_room[p] >= RoomW'(acc_rsp_q[p]) + RoomW'(2);
      grant_port_ok[p] = (adm_port[p] ? port_room_adm[p] : port_room_idle[p]) &&
          (refuse_push[p] ? queue_room_refused[p] : queue_room_idle[p]);
    end
  end

  assign free_room_idle = (|acc_trk_q) ? free_ge_q[1] : free_ge_q[0];
  assign free_room_adm  = (|acc_trk_q) ? free_ge_q[2] : free_ge_q[1];
  assign grant_free_ok  = adm_new ? free_room_adm : free_room_idle;

  // grants go round robin to sources whose port is below its limit and has queue room
  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      grant_elig[s] = pend_nz[s] && port_room_idle[s/NumSrcPerPort] &&
          queue_room_idle[s/NumSrcPerPort];
    end
  end

  logic [NumSrc-1:0] pick_onehot;
  logic [$clog2(NumSrc)-1:0] pick_src;
  logic pick_any;
  logic pick_valid_q;
  logic [$clog2(NumSrc)-1:0] pick_src_q;

  // The ready registers of an idle port at a limit of 1 cycle with a period of three, and a
  // pick that always met the failing phase would never become a grant. A pick that fails on
  // registered state alone is therefore kept for up to two more cycles.
  logic [1:0] pick_tries_q;
  logic pick_keep;
  logic pick_load;
  logic pick_room;

  assign pick_room = port_room_idle[pick_src_q[$clog2(NumSrc)-1-:PortW]] &&
      queue_room_idle[pick_src_q[$clog2(NumSrc)-1-:PortW]] && free_room_idle;
  assign pick_keep = pick_valid_q && pend_nz[pick_src_q] && !pick_room && (pick_tries_q != 2'd2);
  assign pick_load = !pick_keep;

  dorl_rr_arb #(
      .N(NumSrc)
  ) u_grant_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(grant_elig),
      .advance_i(pick_load),
      .gnt_o(pick_onehot),
      .idx_o(pick_src),
      .valid_o(pick_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_src_q   <= '0;
      pick_tries_q <= '0;
    end else if (pick_load) begin
      pick_valid_q <= pick_any;
      pick_src_q   <= pick_src;
      pick_tries_q <= '0;
    end else begin
      pick_tries_q <= pick_tries_q + 1'b1;
    end
  end

  logic unused_pick;
  assign unused_pick = ^pick_onehot;

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      grant_onehot[s] = pick_valid_q && (pick_src_q == $clog2(NumSrc)'(s));
    end
  end

  // a grant leaves one tracker for a waiting request the crossbar may already hold
  assign grant_src  = pick_src_q;
  assign grant_any  = pick_valid_q && pend_nz[pick_src_q];
  assign grant_port = grant_src[$clog2(NumSrc)-1-:PortW];
  assign grant_go   = grant_any && grant_free_ok && grant_port_ok[grant_port];

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      grant_push[p] = grant_go && (grant_port == PortW'(p));
    end
  end

  // reservation time-out
  logic [StampW-1:0] now_q;
  trk_id_t sweep_q;
  trk_id_t check_q;
  logic check_stale_q;
  logic arm_any;
  trk_id_t arm_trk;
  logic [StampW-1:0] arm_stamp;
  logic [StampW-1:0] check_age;
  logic expire;
  logic [SrcIdxW-1:0] expire_src;
  logic [CntW-1:0] expire_rank;

  always_comb begin
    arm_any = 1'b0;
    arm_trk = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (ctrl_pop_i[p] && ctrl_q[p][ctrl_head_q[p]].kind == RspGrant) begin
        arm_any = 1'b1;
        arm_trk = ctrl_q[p][ctrl_head_q[p]].trk;
      end
    end
  end

  // Arm times sit in a register file and one tracker is checked per cycle, so a reservation
  // is released between rsv_timeout + 1 and rsv_timeout + NumTrk cycles after its grant left.
  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width(StampW)
  ) u_stamp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(arm_any),
      .waddr_i(arm_trk),
      .wdata_i(now_q),
      .re_i(1'b1),
      .raddr_i(sweep_q),
      .rdata_o(arm_stamp)
  );

  // The age is compared in the cycle after the read and the expiry acts one cycle later, with
  // the check skipped when the arm time was written during either cycle.
  logic aged_q;
  trk_id_t due_trk_q;
  logic due_stale_q;
  logic expire_due;

  assign check_age = now_q - arm_stamp;

  // a reservation used or released in the cycle it falls due is used, not expired
  assign expire_due = aged_q && rsv_q[due_trk_q] && rsv_armed_q[due_trk_q] && !due_stale_q;
  assign expire = expire_due && !(use_rsv && rsv_oldest[due_trk_q]);
  assign expire_src = rsv_src_q[due_trk_q];
  assign expire_rank = rsv_rank_q[due_trk_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      sweep_q <= '0;
      check_q <= '0;
      check_stale_q <= 1'b1;
      aged_q <= 1'b0;
      due_trk_q <= '0;
      due_stale_q <= 1'b1;
    end else begin
      now_q <= now_q + 1'b1;
      sweep_q <= (sweep_q == trk_id_t'(SweepLast)) ? '0 : sweep_q + 1'b1;
      check_q <= sweep_q;
      check_stale_q <= arm_any && (arm_trk == sweep_q);
      aged_q <= check_age >= StampW'(timeout_limit_q);
      due_trk_q <= check_q;
      due_stale_q <= check_stale_q || (arm_any && arm_trk == check_q);
    end
  end

  always_comb begin
    rsv_clear = '0;
    if (use_rsv) begin
      rsv_clear[oldest_idx] = 1'b1;
    end
    if (expire) begin
      rsv_clear[due_trk_q] = 1'b1;
    end
  end

  // the count follows the registered expiry pulse, a cycle behind it
  logic [31:0] timeout_count_next;

  assign timeout_count_next = rsv_timeout_count_q + 32'(rsv_timeout_count_q != '1);

  // reservation flags and ranks
  logic [NumSrc-1:0] src_granted;
  logic [NumSrc-1:0] src_used;
  logic [NumSrc-1:0] src_expired;
  logic [  CntW-1:0] grant_rank;

  always_comb begin
    grant_rank = '0;
    for (int s = 0; s < NumSrc; s++) begin
      src_granted[s] = grant_go && grant_onehot[s];
      src_used[s] = use_rsv && (req_source == SrcIdxW'(s));
      src_expired[s] = expire && (expire_src == SrcIdxW'(s));
      if (grant_onehot[s]) begin
        grant_rank = rsv_count_q[s] - CntW'(src_used[s]) - CntW'(src_expired[s]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_q <= '0;
      rsv_src_q <= '0;
      rsv_armed_q <= '0;
      rsv_rank_q <= '0;
      rsv_count_q <= '0;
      rsv_timeout_q <= 1'b0;
      rsv_timeout_count_q <= '0;
    end else begin
      rsv_timeout_q <= expire;
      if (rsv_timeout_q) begin
        rsv_timeout_count_q <= timeout_count_next;
      end
      for (int k = 0; k < NumTrk; k++) begin
        if (arm_any && arm_trk == trk_id_t'(k) && rsv_q[k]) begin
          rsv_armed_q[k] <= 1'b1;
        end
        rsv_rank_q[k] <= rsv_rank_q[k] -
            CntW'(use_rsv && rsv_match[k] && rsv_rank_q[k] != '0) -
            CntW'(expire && rsv_src_q[k] == expire_src && rsv_rank_q[k] > expire_rank);
      end
      for (int s = 0; s < NumSrc; s++) begin
        rsv_count_q[s] <= rsv_count_q[s] + CntW'(src_granted[s]) - CntW'(src_used[s]) -
                          CntW'(src_expired[s]);
      end
      rsv_q <= rsv_q & ~rsv_clear;
      if (grant_go) begin
        rsv_q[free_high] <= 1'b1;
        rsv_src_q[free_high] <= SrcIdxW'(grant_src);
        rsv_armed_q[free_high] <= 1'b0;
        rsv_rank_q[free_high] <= grant_rank;
      end
    end
  end

  // reservations cleared per port, toward the counters
  logic [NumPorts-1:0][1:0] port_rsv_cleared;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_rsv_cleared[p] = 2'(rel_rsv && req_port_i == PortW'(p)) +
          2'(expire && expire_src[SrcIdxW-1-:PortW] == PortW'(p));
    end
  end

  logic [CntW-1:0] free_count;
  logic [NumPorts-1:0][CntW-1:0] port_count;
  logic [CntW-1:0] release_q;
  logic [NumPorts-1:0][CntW-1:0] port_release_q;

  dorl_trk_count u_count (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_done_i(init_done_i),
      .trk_limit_i(cfg_i.trk_limit),
      .free_i(free_i),
      .port_i(port_i),
      .adm_new_i(adm_new),
      .adm_port_i(adm_port),
      .grant_go_i(grant_go),
      .grant_push_i(grant_push),
      .rel_rsv_i(rel_rsv),
      .expire_i(expire),
      .port_rsv_cleared_i(port_rsv_cleared),
      .refuse_push_i(refuse_push),
      .ctrl_room_i(ctrl_room),
      .free_ge_o(free_ge_q),
      .port_lt_o(port_lt_q),
      .acc_trk_o(acc_trk_q),
      .acc_rsp_o(acc_rsp_q),
      .free_count_o(free_count),
      .port_count_o(port_count),
      .release_o(release_q),
      .port_release_o(port_release_q)
  );

  // pending grant counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        if (refuse_retry && req_source == SrcIdxW'(s) && !src_granted[s]) begin
          if (pend_q[s] != '1) begin
            pend_q[s] <= pend_q[s] + 1'b1;
          end
        end else if (src_granted[s] && !(refuse_retry && req_source == SrcIdxW'(s))) begin
          pend_q[s] <= pend_q[s] - 1'b1;
        end
      end
    end
  end

  // control queues, the refusal is written ahead of a grant in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_head_q  <= '0;
      ctrl_count_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (ctrl_pop_i[p]) begin
          ctrl_head_q[p] <= CtrlPtrW'(ctrl_head_q[p] + 1'b1);
        end
        ctrl_count_q[p] <= ctrl_count_q[p] + CtrlCntW'(refuse_push[p]) +
                           CtrlCntW'(grant_push[p]) - CtrlCntW'(ctrl_pop_i[p]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (refuse_push[p]) begin
        ctrl_q[p][CtrlPtrW'(ctrl_head_q[p]+ctrl_count_q[p])] <= '{
            kind: refuse_retry ? RspRetry : RspComp,
            status: refuse_retry ? StsOk : StsRefused,
            src: req_src_i,
            txn: req_txn_i,
            trk: '0
        };
      end
      if (grant_push[p]) begin
        ctrl_q[p][CtrlPtrW'(ctrl_head_q[p]+ctrl_count_q[p]+CtrlCntW'(refuse_push[p]))] <= '{
            kind: RspGrant,
            status: StsOk,
            src: grant_src[SrcW-1:0],
            txn: '0,
            trk: free_high
        };
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      ctrl_valid_o[p] = (ctrl_count_q[p] != '0);
      ctrl_o[p] = '0;
      ctrl_o[p].kind = ctrl_q[p][ctrl_head_q[p]].kind;
      ctrl_o[p].status = ctrl_q[p][ctrl_head_q[p]].status;
      ctrl_o[p].src = ctrl_q[p][ctrl_head_q[p]].src;
      ctrl_o[p].txn = ctrl_q[p][ctrl_head_q[p]].txn;
      ctrl_o[p].port = PortW'(p);
      ctrl_o[p].slice = slice_id_i;
    end
  end

  assign acc_trk_o = acc_trk_q;
  assign acc_rsp_o = acc_rsp_q;

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.part_count, cfg_i.scrub_en, cfg_i.scrub_interval, cfg_i.retire_threshold,
                        free_ge_q[3]};

`ifndef DORL_ASSERT_ON
  logic unused_counts;
  assign unused_counts = ^{free_count, port_count, release_q, port_release_q};
`endif
  assign rsv_timeout_o = rsv_timeout_q;
  assign rsv_timeout_count_o = rsv_timeout_count_q;

  // checks
  `DORL_ASSERT(one_tracker_per_reservation, (rsv_q & active_i) == '0)
  `DORL_ASSERT(wait_has_tracker,
               req_valid_i && !is_release && req_admit_i == AdmitWait |-> free_any && port_ok)
  `DORL_ASSERT(grant_tracker_free,
               grant_go |-> free_vec[free_high] && !(adm_new && free_low == free_high))
  `DORL_ASSERT(reserved_not_reused, adm_new |-> !rsv_q[free_low] && !active_i[free_low])
  `DORL_ASSERT(oldest_unique, $onehot0(rsv_oldest))
  `DORL_ASSERT(oldest_exists, |rsv_match |-> |rsv_oldest)
  `DORL_ASSERT(has_rsv_is_match, req_has_rsv == |rsv_oldest)
  `DORL_ASSERT(free_count_in_range, free_count <= CntW'(NumTrk))

  for (genvar p = 0; p < NumPorts; p++) begin : g_ctrl_chk
    `DORL_ASSERT(ctrl_no_overflow,
                 ctrl_count_q[p] + CtrlCntW'(refuse_push[p]) +
                                   CtrlCntW'(grant_push[p]) <= CtrlCntW'(CtrlDepth) +
                                   CtrlCntW'(ctrl_pop_i[p]))
    `DORL_ASSERT(ctrl_pop_valid, ctrl_pop_i[p] |-> ctrl_valid_o[p])
    `DORL_ASSERT(grant_below_limit, grant_push[p] |-> port_count[p] < CntW'(trk_limit_q))
  end

`ifdef DORL_ASSERT_ON
  // population counts that the registered counters replace
  logic [CntW-1:0] free_pop;
  logic [NumPorts-1:0][CntW-1:0] port_pop;
  logic [NumSrc-1:0][CntW-1:0] src_pop;
  logic rank_clash;

  always_comb begin
    free_pop = '0;
    port_pop = '0;
    src_pop = '0;
    rank_clash = 1'b0;
    for (int k = 0; k < NumTrk; k++) begin
      free_pop = free_pop + CntW'(free_vec[k]);
      for (int p = 0; p < NumPorts; p++) begin
        port_pop[p] = port_pop[p] + CntW'(active_i[k] && port_i[k] == PortW'(p)) +
            CntW'(rsv_q[k] && rsv_src_q[k][SrcIdxW-1-:PortW] == PortW'(p));
      end
      for (int s = 0; s < NumSrc; s++) begin
        src_pop[s] = src_pop[s] + CntW'(rsv_q[k] && rsv_src_q[k] == SrcIdxW'(s));
      end
      for (int m = k + 1; m < NumTrk; m++) begin
        if (rsv_q[k] && rsv_q[m] && rsv_src_q[k] == rsv_src_q[m] &&
            rsv_rank_q[k] == rsv_rank_q[m]) begin
          rank_clash = 1'b1;
        end
      end
    end
  end

  `DORL_ASSERT(free_count_exact, free_count == free_pop)

  // the flags against the counters they stand for
  logic flags_wrong;

  always_comb begin
    flags_wrong = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (free_ge_q[k] != (free_count - release_q >= CntW'(k + 1))) begin
        flags_wrong = 1'b1;
      end
      for (int p = 0; p < NumPorts; p++) begin
        if (port_lt_q[p][k] != ((CntW + 1)'(port_count[p] + port_release_q[p]) + (CntW + 1)'(k) <
                                (CntW + 1)'(trk_limit_q))) begin
          flags_wrong = 1'b1;
        end
      end
    end
  end

  `DORL_ASSERT(count_flags_exact, !flags_wrong)
  `DORL_ASSERT(port_count_exact, port_count == port_pop)
  `DORL_ASSERT(rsv_count_exact, rsv_count_q == src_pop)
  `DORL_ASSERT(rank_distinct, !rank_clash)
  `DORL_ASSERT(free_is_active, (free_i & ~active_i) == '0)

  // a reservation is armed after its grant, so the oldest rank is armed first
  logic rank_arm_order;

  always_comb begin
    rank_arm_order = 1'b1;
    for (int k = 0; k < NumTrk; k++) begin
      for (int m = 0; m < NumTrk; m++) begin
        if (rsv_q[k] && rsv_q[m] && rsv_src_q[k] == rsv_src_q[m] &&
            rsv_rank_q[k] < rsv_rank_q[m] && rsv_armed_q[m] && !rsv_armed_q[k]) begin
          rank_arm_order = 1'b0;
        end
      end
    end
  end

  `DORL_ASSERT(rank_follows_arm_order, rank_arm_order)
`endif

endmodule
