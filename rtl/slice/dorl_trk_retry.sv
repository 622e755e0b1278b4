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
    input logic [NumTrk-1:0][PortW-1:0] port_i,

    output logic adm_new_o,
    output logic adm_rsv_o,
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
  localparam int unsigned CntW = TrkW + 1;
  localparam int unsigned PendW = 8;
  localparam int unsigned TimerW = 16;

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
  logic [NumTrk-1:0][TimerW-1:0] rsv_timer_q;
  logic [NumTrk-1:0][NumTrk-1:0] rsv_older_q;
  logic rsv_timeout_q;
  logic [31:0] rsv_timeout_count_q;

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
  logic [NumTrk-1:0] rsv_expired;
  logic [NumTrk-1:0] rsv_arm;
  logic [NumTrk-1:0] rsv_clear;
  trk_id_t oldest_idx;
  trk_id_t expire_idx;
  trk_id_t free_low;
  trk_id_t free_high;
  logic free_any;
  logic [CntW-1:0] free_count;
  logic [NumPorts-1:0][CntW-1:0] port_count;
  logic [NumSrc-1:0] pend_nz;
  logic pend_any;
  logic port_ok;

  logic is_release;
  logic adm_new;
  logic adm_rsv;
  logic rel_rsv;
  logic refuse_retry;
  logic refuse_err;
  logic [NumPorts-1:0] refuse_push;

  logic [NumSrc-1:0] grant_elig;
  logic [NumSrc-1:0] grant_onehot;
  logic [$clog2(NumSrc)-1:0] grant_src;
  logic grant_any;
  logic grant_go;
  logic [PortW-1:0] grant_port;
  logic [NumPorts-1:0] grant_push;
  logic [NumPorts-1:0] grant_room;
  logic [NumPorts-1:0][CtrlCntW:0] ctrl_room;

  logic expire;

  assign req_source = {req_port_i, req_src_i};
  assign free_vec   = ~active_i & ~rsv_q;
  assign free_any   = |free_vec;

  // lowest free tracker for admission, highest for a grant
  always_comb begin
    free_low  = '0;
    free_high = '0;
    for (int k = NumTrk - 1; k >= 0; k--) begin
      if (free_vec[k]) begin
        free_low = trk_id_t'(k);
      end
    end
    for (int k = 0; k < NumTrk; k++) begin
      if (free_vec[k]) begin
        free_high = trk_id_t'(k);
      end
    end
  end

  always_comb begin
    free_count = '0;
    for (int k = 0; k < NumTrk; k++) begin
      free_count = free_count + CntW'(free_vec[k]);
    end
  end

  // trackers held per port, reservations included
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_count[p] = '0;
      for (int k = 0; k < NumTrk; k++) begin
        if ((active_i[k] && port_i[k] == PortW'(p)) ||
            (rsv_q[k] && rsv_src_q[k][SrcIdxW-1-:PortW] == PortW'(p))) begin
          port_count[p] = port_count[p] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      pend_nz[s] = (pend_q[s] != '0);
    end
  end

  assign pend_any = |pend_nz;
  assign port_ok  = (port_count[req_port_i] < CntW'(cfg_i.trk_limit));

  // oldest reservation of the requesting source
  always_comb begin
    for (int k = 0; k < NumTrk; k++) begin
      rsv_match[k] = rsv_q[k] && (rsv_src_q[k] == req_source);
    end
    for (int k = 0; k < NumTrk; k++) begin
      rsv_oldest[k] = rsv_match[k] && !(|(rsv_match & rsv_older_q[k]));
    end
  end

  always_comb begin
    oldest_idx = '0;
    for (int k = NumTrk - 1; k >= 0; k--) begin
      if (rsv_oldest[k]) begin
        oldest_idx = trk_id_t'(k);
      end
    end
  end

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
        rel_rsv = |rsv_match;
      end else begin
        unique case (req_admit_i)
          AdmitReserved: begin
            adm_rsv = |rsv_match;
            refuse_err = !(|rsv_match);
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

  assign adm_new_o = adm_new;
  assign adm_rsv_o = adm_rsv;
  assign adm_trk_o = adm_rsv ? oldest_idx : free_low;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      refuse_push[p] = (refuse_retry || refuse_err) && (req_port_i == PortW'(p));
      ctrl_room[p] = (CtrlCntW + 1)'(CtrlDepth) - (CtrlCntW + 1)'(ctrl_count_q[p]);
      grant_room[p] = ctrl_room[p] >=
          (CtrlCntW + 1)'(refuse_push[p]) + (CtrlCntW + 1)'(acc_rsp_q[p]) + 1'b1;
    end
  end

  // grants go round robin to sources whose port is below its limit and has queue room
  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      grant_elig[s] = pend_nz[s] && grant_room[s/NumSrcPerPort] &&
          (port_count[s/NumSrcPerPort] + CntW'(adm_new && req_port_i == PortW'(s / NumSrcPerPort)) +
           CntW'(acc_trk_q[s/NumSrcPerPort]) < CntW'(cfg_i.trk_limit));
    end
  end

  dorl_rr_arb #(
      .N(NumSrc)
  ) u_grant_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(grant_elig),
      .advance_i(grant_go),
      .gnt_o(grant_onehot),
      .idx_o(grant_src),
      .valid_o(grant_any)
  );

  // a grant leaves one tracker for a waiting request the crossbar may already hold
  assign grant_go   = grant_any && (free_count >= CntW'(adm_new) + CntW'(|acc_trk_q) + 1'b1);
  assign grant_port = grant_src[$clog2(NumSrc)-1-:PortW];

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      grant_push[p] = grant_go && (grant_port == PortW'(p));
    end
  end

  // the time-out runs from the cycle the grant leaves, one expiry per cycle
  always_comb begin
    rsv_arm = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (ctrl_pop_i[p] && ctrl_q[p][ctrl_head_q[p]].kind == RspGrant) begin
        rsv_arm[ctrl_q[p][ctrl_head_q[p]].trk] = 1'b1;
      end
    end
    for (int k = 0; k < NumTrk; k++) begin
      rsv_expired[k] = rsv_q[k] && rsv_armed_q[k] && (rsv_timer_q[k] == '0) &&
                       !((adm_rsv || rel_rsv) && oldest_idx == trk_id_t'(k));
    end
    expire_idx = '0;
    for (int k = NumTrk - 1; k >= 0; k--) begin
      if (rsv_expired[k]) begin
        expire_idx = trk_id_t'(k);
      end
    end
  end

  assign expire = |rsv_expired;

  always_comb begin
    rsv_clear = '0;
    if (adm_rsv || rel_rsv) begin
      rsv_clear[oldest_idx] = 1'b1;
    end
    if (expire) begin
      rsv_clear[expire_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_q <= '0;
      rsv_src_q <= '0;
      rsv_armed_q <= '0;
      rsv_timer_q <= '0;
      rsv_older_q <= '0;
      rsv_timeout_q <= 1'b0;
      rsv_timeout_count_q <= '0;
    end else begin
      rsv_timeout_q <= expire;
      for (int k = 0; k < NumTrk; k++) begin
        if (rsv_arm[k] && rsv_q[k]) begin
          rsv_armed_q[k] <= 1'b1;
          rsv_timer_q[k] <= cfg_i.rsv_timeout;
        end else if (rsv_armed_q[k] && rsv_timer_q[k] != '0) begin
          rsv_timer_q[k] <= rsv_timer_q[k] - 1'b1;
        end
      end
      if (expire) begin
        rsv_timeout_count_q <= rsv_timeout_count_q + 1'b1;
      end
      for (int k = 0; k < NumTrk; k++) begin
        rsv_older_q[k] <= rsv_older_q[k] & ~rsv_clear;
      end
      rsv_q <= rsv_q & ~rsv_clear;
      if (grant_go) begin
        rsv_q[free_high] <= 1'b1;
        rsv_src_q[free_high] <= SrcIdxW'(grant_src);
        rsv_armed_q[free_high] <= 1'b0;
        rsv_older_q[free_high] <= rsv_q & ~rsv_clear;
      end
    end
  end

  // pending grant counters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        if (refuse_retry && req_source == SrcIdxW'(s) && !(grant_go && grant_onehot[s])) begin
          if (pend_q[s] != '1) begin
            pend_q[s] <= pend_q[s] + 1'b1;
          end
        end else if (grant_go && grant_onehot[s] && !(refuse_retry && req_source == SrcIdxW'(s)))
        begin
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

  // ready vectors toward the crossbar, leaving room for the request already in its register
  logic [NumPorts-1:0] acc_trk_d;
  logic [NumPorts-1:0] acc_rsp_d;
  logic [CntW-1:0] free_after;
  logic pick_any;

  assign free_after = free_count - CntW'(adm_new) - CntW'(grant_go);
  assign pick_any   = |(acc_trk_q | acc_rsp_q);

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      acc_trk_d[p] = init_done_i && (free_after >= CntW'(pick_any) + 1'b1) &&
          (port_count[p] + CntW'(adm_new && req_port_i == PortW'(p)) +
           CntW'(grant_push[p]) + CntW'(acc_trk_q[p] || acc_rsp_q[p]) + 1'b1
           <= CntW'(cfg_i.trk_limit));
      acc_rsp_d[p] = init_done_i &&
          (ctrl_room[p] >= (CtrlCntW + 1)'(refuse_push[p]) + (CtrlCntW + 1)'(grant_push[p]) +
                           (CtrlCntW + 1)'(acc_rsp_q[p]) + 1'b1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_trk_q <= '0;
      acc_rsp_q <= '0;
    end else begin
      acc_trk_q <= acc_trk_d;
      acc_rsp_q <= acc_rsp_d;
    end
  end

  assign acc_trk_o = acc_trk_q;
  assign acc_rsp_o = acc_rsp_q;

  logic unused_cfg;
  assign unused_cfg = ^cfg_i.part_count;
  assign rsv_timeout_o = rsv_timeout_q;
  assign rsv_timeout_count_o = rsv_timeout_count_q;

  // checks
  `DORL_ASSERT(one_tracker_per_reservation, (rsv_q & active_i) == '0)
  `DORL_ASSERT(wait_has_tracker,
               req_valid_i && !is_release && req_admit_i == AdmitWait |-> free_any && port_ok)
  `DORL_ASSERT(grant_tracker_free,
               grant_go |-> free_vec[free_high] && !(adm_new && free_low == free_high))
  `DORL_ASSERT(reserved_not_reused, adm_new |-> !rsv_q[free_low])

  for (genvar p = 0; p < NumPorts; p++) begin : g_ctrl_chk
    `DORL_ASSERT(ctrl_no_overflow,
                 ctrl_count_q[p] + CtrlCntW'(refuse_push[p]) +
                                   CtrlCntW'(grant_push[p]) <= CtrlCntW'(CtrlDepth) +
                                   CtrlCntW'(ctrl_pop_i[p]))
    `DORL_ASSERT(ctrl_pop_valid, ctrl_pop_i[p] |-> ctrl_valid_o[p])
    `DORL_ASSERT(grant_below_limit, grant_push[p] |-> port_count[p] < CntW'(cfg_i.trk_limit))
  end


endmodule
