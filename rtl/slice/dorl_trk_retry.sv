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
    input logic [NumPorts-1:0] grant_sent_i,
    input trk_id_t [NumPorts-1:0] grant_sent_trk_i,

    output logic [NumPorts-1:0] acc_trk_o,
    output logic [NumPorts-1:0] acc_rsp_o,

    output logic rsv_timeout_o,
    output logic [31:0] rsv_timeout_count_o
);

  localparam int unsigned SrcIdxW = PortW + SrcW;
  localparam int unsigned CtrlCntW = $clog2(CtrlDepth + 1);
  localparam int unsigned RoomW = CtrlCntW + 1;
  localparam int unsigned CntW = TrkW + 1;

  logic [SrcIdxW-1:0] req_source;
  logic [NumTrk-1:0] rsv;
  logic [NumTrk-1:0][SrcIdxW-1:0] rsv_src;
  logic [NumSrc-1:0] has_rsv;
  trk_id_t oldest_idx;
  logic expire;
  logic [PortW-1:0] expire_port;
  logic [NumTrk-1:0] free_vec;
  trk_id_t free_low;
  trk_id_t free_high;
  logic free_any;
  logic pend_any;
  logic port_ok;
  logic req_has_rsv;

  logic [3:0] free_ge_q;
  logic [NumPorts-1:0][3:0] port_lt_q;
  logic [NumPorts-1:0] acc_trk_q;
  logic [NumPorts-1:0] acc_rsp_q;
  logic [NumPorts-1:0][RoomW-1:0] ctrl_room;

  logic is_release;
  logic adm_new;
  logic adm_rsv;
  logic rel_rsv;
  logic use_rsv;
  logic refuse_retry;
  logic refuse_err;
  logic [NumPorts-1:0] refuse_push;
  logic [NumPorts-1:0] adm_port;

  logic grant_go;
  logic [SrcIdxW-1:0] grant_src;
  logic [NumPorts-1:0] grant_push;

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
  assign free_vec   = ~active_i & ~rsv;
  assign free_any   = free_ge_q[0];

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

  // limit and reservation flags are registered, the request only selects one
  assign port_ok = port_lt_q[req_port_i][0];
  assign req_has_rsv = has_rsv[req_source];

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

  assign use_rsv = adm_rsv || rel_rsv;
  assign adm_valid_o = adm_new || adm_rsv;
  assign adm_trk_o = adm_rsv ? oldest_idx : free_low;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      adm_port[p] = adm_new && (req_port_i == PortW'(p));
      refuse_push[p] = (refuse_retry || refuse_err) && (req_port_i == PortW'(p));
    end
  end

  // request kinds as the grant and the expiry see them
  logic req_wait;
  logic req_may_refuse;
  logic req_use_kind;

  assign req_wait = req_valid_i && !is_release && req_admit_i == AdmitWait;
  assign req_use_kind = req_valid_i && (is_release || req_admit_i == AdmitReserved);
  assign req_may_refuse = req_valid_i && !is_release && req_admit_i != AdmitWait;

  dorl_trk_grant #(
      .RoomW(RoomW)
  ) u_grant (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_source_i(req_source),
      .refuse_retry_i(refuse_retry),
      .wait_i(req_wait),
      .maybe_refuse_i(req_may_refuse),
      .free_ge_i(free_ge_q[2:0]),
      .port_lt_i(port_lt_q),
      .acc_trk_i(acc_trk_q),
      .acc_rsp_i(acc_rsp_q),
      .ctrl_room_i(ctrl_room),
      .pend_any_o(pend_any),
      .grant_o(grant_go),
      .grant_src_o(grant_src),
      .grant_push_o(grant_push)
  );

  dorl_trk_rsv u_rsv (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .timeout_i(cfg_i.rsv_timeout),
      .req_source_i(req_source),
      .use_i(use_rsv),
      .use_kind_i(req_use_kind),
      .grant_i(grant_go),
      .grant_src_i(grant_src),
      .grant_trk_i(free_high),
      .arm_i(grant_sent_i),
      .arm_trk_i(grant_sent_trk_i),
      .rsv_o(rsv),
      .rsv_src_o(rsv_src),
      .has_rsv_o(has_rsv),
      .oldest_o(oldest_idx),
      .expire_o(expire),
      .expire_port_o(expire_port),
      .timeout_o(rsv_timeout_o),
      .timeout_count_o(rsv_timeout_count_o)
  );

  dorl_trk_ctrlq #(
      .CtrlDepth(CtrlDepth)
  ) u_ctrlq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i(slice_id_i),
      .refuse_push_i(refuse_push),
      .refuse_retry_i(refuse_retry),
      .req_src_i(req_src_i),
      .req_txn_i(req_txn_i),
      .grant_push_i(grant_push),
      .grant_src_i(grant_src[SrcW-1:0]),
      .grant_trk_i(free_high),
      .room_o(ctrl_room),
      .ctrl_valid_o(ctrl_valid_o),
      .ctrl_o(ctrl_o),
      .ctrl_pop_i(ctrl_pop_i)
  );

  // reservations cleared per port, toward the counters
  logic [NumPorts-1:0][1:0] port_rsv_cleared;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_rsv_cleared[p] = 2'(rel_rsv && req_port_i == PortW'(p)) +
          2'(expire && expire_port == PortW'(p));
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
      .acc_trk_out_o(acc_trk_o),
      .acc_rsp_out_o(acc_rsp_o),
      .free_count_o(free_count),
      .port_count_o(port_count),
      .release_o(release_q),
      .port_release_o(port_release_q)
  );

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.part_count, cfg_i.scrub_en, cfg_i.scrub_interval, cfg_i.retire_threshold,
                        free_ge_q[3]};

`ifndef DORL_ASSERT_ON
  logic unused_counts;
  assign unused_counts = ^{free_count, port_count, release_q, port_release_q, rsv_src};
`endif

  // checks
  `DORL_ASSERT(one_tracker_per_reservation, (rsv & active_i) == '0)
  `DORL_ASSERT(wait_has_tracker,
               req_valid_i && !is_release && req_admit_i == AdmitWait |-> free_any && port_ok)
  `DORL_ASSERT(grant_tracker_free,
               grant_go |-> free_vec[free_high] && !(adm_new && free_low == free_high))
  `DORL_ASSERT(reserved_not_reused, adm_new |-> !rsv[free_low] && !active_i[free_low])
  `DORL_ASSERT(free_count_in_range, free_count <= CntW'(NumTrk))

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_chk
    `DORL_ASSERT(grant_below_limit, grant_push[p] |-> port_count[p] < CntW'(trk_limit_q))
  end

`ifdef DORL_ASSERT_ON
  // population counts that the registered counters replace
  logic [CntW-1:0] free_pop;
  logic [NumPorts-1:0][CntW-1:0] port_pop;

  always_comb begin
    free_pop = '0;
    port_pop = '0;
    for (int k = 0; k < NumTrk; k++) begin
      free_pop = free_pop + CntW'(free_vec[k]);
      for (int p = 0; p < NumPorts; p++) begin
        port_pop[p] = port_pop[p] + CntW'(active_i[k] && port_i[k] == PortW'(p)) +
            CntW'(rsv[k] && rsv_src[k][SrcIdxW-1-:PortW] == PortW'(p));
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
  `DORL_ASSERT(free_is_active, (free_i & ~active_i) == '0)
`endif

endmodule
