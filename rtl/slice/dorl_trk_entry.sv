`include "dorl_assert.svh"

module dorl_trk_entry
  import dorl_pkg::*;
  import dorl_trk_entry_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic adm_i,
    input line_op_e adm_op_i,
    input logic adm_full_i,
    input logic adm_poison_i,
    input logic [PortW-1:0] adm_port_i,

    input logic wake_i,

    output logic tp_fill_want_o,
    output logic tp_replay_want_o,
    output logic tp_wait_o,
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
    input logic dop_acc_i,
    input logic dop_rsp_i,
    input logic devt_valid_i,
    input ecc_status_e devt_status_i,

    output logic mreq_want_o,
    input logic mreq_take_i,
    input logic fevt_valid_i,
    input fill_status_e fevt_status_i,
    input logic fevt_dec_err_i,

    output logic nreq_want_o,
    output logic nreq_poison_o,
    input logic nreq_take_i,
    input logic nevt_valid_i,
    input rsp_status_e nevt_status_i,

    output logic [NumPorts-1:0] cred_want_o,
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
    input  logic evt_take_mrel_i,
    input  logic evt_take_notice_i,
    input  logic evt_take_drop_i,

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
    output logic [PortW-1:0] port_o,
    output logic free_o,
    output logic busy_o,
    output logic vic_live_o,
    output logic [WayW-1:0] way_o
);



  entry_t q;
  entry_t decided;
  entry_t d;
  logic rd_tried_q;
  logic rd_tried_d;
  logic rsp_slot_q;
  logic rsp_slot_d;
  entry_status_t status;
  entry_out_t out_q;

  logic is_read;
  logic way_ops_done;
  logic rsp_ready;
  logic release_now;
  logic tp_evt;
  tp_result_e result;
  logic owner_written;
  logic owner_err;
  logic owner_poison;
  logic hop_sent;

  // op classes
  assign is_read = op_is_read(q.op);

  assign tp_evt = tp_rsp_valid_i;
  assign result = tp_rsp_i.result;
  assign hop_sent = tp_evt && (q.state == StLookup) && (result == TpHit) && tp_rsp_i.data_op;

  // owner found in the cycle after the merge result, later changes arrive as events
  assign owner_written = q.own_written || (written_evt_valid_i && written_evt_trk_i == q.owner);
  assign owner_err = q.own_err || (err_evt_valid_i[0] && err_evt_trk_i[0] == q.owner) ||
      (err_evt_valid_i[1] && err_evt_trk_i[1] == q.owner);
  assign owner_poison = q.own_written ? q.own_poison : written_evt_poison_i;

  // progress of the array access
  assign status = status_of(q, rsp_slot_q);
  assign way_ops_done = status.way_ops_done;
  assign rsp_ready = status.rsp_ready;
  assign release_now = status.release_now;

  // next state: the tag decision, then the progress of the issued ops and events
  dorl_trk_entry_decide u_decide (
      .q(q),
      .tp_take_i(tp_take_i),
      .wake_i(wake_i),
      .tp_rsp_valid_i(tp_rsp_valid_i),
      .tp_rsp_i(tp_rsp_i),
      .merge_load_i(merge_load_i),
      .merge_owner_i(merge_owner_i),
      .merge_written_i(merge_written_i),
      .merge_err_i(merge_err_i),
      .merge_poison_i(merge_poison_i),
      .owner_written_i(owner_written),
      .owner_err_i(owner_err),
      .owner_poison_i(owner_poison),
      .d_o(decided)
  );

  dorl_trk_entry_progress u_progress (
      .q(q),
      .decided_i(decided),
      .adm_i(adm_i),
      .adm_op_i(adm_op_i),
      .adm_full_i(adm_full_i),
      .adm_poison_i(adm_poison_i),
      .adm_port_i(adm_port_i),
      .tp_take_i(tp_take_i),
      .tp_rsp_valid_i(tp_rsp_valid_i),
      .tp_result_i(result),
      .hop_sent_i(hop_sent),
      .dop_take_i(dop_take_i),
      .dop_acc_i(dop_acc_i),
      .dop_rsp_i(dop_rsp_i),
      .devt_valid_i(devt_valid_i),
      .devt_status_i(devt_status_i),
      .mreq_take_i(mreq_take_i),
      .fevt_valid_i(fevt_valid_i),
      .fevt_status_i(fevt_status_i),
      .fevt_dec_err_i(fevt_dec_err_i),
      .nreq_take_i(nreq_take_i),
      .nevt_valid_i(nevt_valid_i),
      .nevt_status_i(nevt_status_i),
      .cred_give_i(cred_give_i),
      .crsp_take_i(crsp_take_i),
      .lrsp_take_i(lrsp_take_i),
      .evt_take_i(evt_take_i),
      .evt_take_mrel_i(evt_take_mrel_i),
      .evt_take_notice_i(evt_take_notice_i),
      .evt_take_drop_i(evt_take_drop_i),
      .way_ops_done_i(way_ops_done),
      .release_now_i(release_now),
      .d_o(d)
  );
  // Rises of the fill flags are registered before they are broadcast to merged reads, so the
  // events leave a flop. A failed fill is named by the tag result or by the fill event.
  logic written_rise_q;
  logic [1:0] err_rise_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_rise_q <= 1'b0;
      err_rise_q <= '0;
    end else begin
      written_rise_q <= d.fill_written && !q.fill_written;
      err_rise_q[0]  <= d.fill_err && !q.fill_err && tp_evt;
      err_rise_q[1]  <= d.fill_err && !q.fill_err && fevt_valid_i;
    end
  end

  // a read op waits one cycle for a response credit before it falls back to the line buffer
  assign rd_tried_d = q.rd_pend && !dop_take_i;
  assign rsp_slot_d = (crsp_take_i || lrsp_take_i) || (rsp_slot_q && !rsp_acc_i);

  // The outputs are decoded from the next state and registered beside it, so every output
  // leaves a flop and still changes in the same cycle as the state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      q <= EntryReset;
      rd_tried_q <= 1'b0;
      rsp_slot_q <= 1'b0;
      out_q <= outputs_of(EntryReset, 1'b0, 1'b0);
    end else begin
      q <= d;
      rd_tried_q <= rd_tried_d;
      rsp_slot_q <= rsp_slot_d;
      out_q <= outputs_of(d, rd_tried_d, rsp_slot_d);
    end
  end

  // requests toward the shared channels
  assign tp_wait_o = out_q.tp_wait;
  assign tp_replay_want_o = out_q.tp_replay_want;
  assign tp_fill_want_o = out_q.tp_fill_want;
  assign tp_kind_o = out_q.tp_kind;
  assign tp_state_o = out_q.tp_state;
  assign tp_dirty_o = out_q.tp_dirty;
  assign tp_poison_o = out_q.tp_poison;

  assign dop_want_o = out_q.dop_want;
  assign dop_kind_o = out_q.dop_kind;
  assign dop_poison_o = out_q.dop_poison;

  assign mreq_want_o = out_q.mreq_want;
  assign nreq_want_o = q.nreq_pend;
  assign nreq_poison_o = q.wr_poison;

  assign cred_want_o = out_q.cred_want;
  assign credit_o = q.credit;
  assign crsp_want_o = out_q.crsp_want;
  assign lrsp_want_o = out_q.lrsp_want;
  assign rsp_kind_o = q.rsp_kind;
  assign rsp_status_o = q.rsp_status;
  assign rsp_poison_o = q.rsp_poison;

  assign mrel_want_o = q.mrel_pend;
  assign notice_want_o = out_q.notice_want;
  assign drop_want_o = q.drop_pend;

  assign fill_owner_o = q.alloc;
  assign fill_written_o = q.fill_written;
  assign fill_err_o = q.fill_err;
  assign fill_poison_o = q.fill_bad || q.lost;
  assign fill_written_rise_o = written_rise_q;
  assign fill_err_rise_o = err_rise_q;

  assign active_o = out_q.active;
  assign undecided_o = out_q.undecided;
  assign in_pipe_o = out_q.in_pipe;
  assign hold_o = out_q.hold;
  assign write_class_o = out_q.write_class;
  assign is_read_o = is_read;
  assign op_o = q.op;
  assign full_o = q.full;
  assign port_o = q.port;
  assign free_o = out_q.free;
  assign busy_o = q.busy;
  assign vic_live_o = out_q.vic_live;
  assign way_o = q.way;

  // checks
  `DORL_ASSERT(adm_only_when_idle, adm_i |-> q.state == StIdle)
  `DORL_ASSERT(tp_rsp_expected,
               tp_evt |-> q.state == StLookup || (q.tp_out && result inside {TpDone, TpReplay}))
  `DORL_ASSERT(merge_only_reads, tp_evt && q.state == StLookup && result == TpMerge |-> is_read)
  `DORL_ASSERT(owner_after_merge, merge_load_i |-> q.state == StMerge && !q.own_valid)
  `DORL_ASSERT(devt_expected, devt_valid_i |-> q.dop_out != '0)
  `DORL_ASSERT(fevt_expected, fevt_valid_i |-> q.fill_wait && !q.mreq_pend)
  `DORL_ASSERT(nevt_expected, nevt_valid_i |-> q.nevt_wait && !q.nreq_pend)
  `DORL_ASSERT(dop_out_no_wrap, dop_take_i |-> q.dop_out != 2'd3)
  `DORL_ASSERT(one_op_in_slot, dop_take_i |-> !q.in_slot || dop_acc_i)
  `DORL_ASSERT(data_op_only_for_reads, hop_sent |-> is_read)
  `DORL_ASSERT(
      evt_take_wanted,
      evt_take_i |-> (evt_take_mrel_i && q.mrel_pend) || (evt_take_notice_i && q.notice_pend) || (evt_take_drop_i && q.drop_pend))
  `DORL_ASSERT(acc_has_op, dop_acc_i |-> q.in_slot)
  `DORL_ASSERT(acc_has_rsp, rsp_acc_i |-> rsp_slot_q)
  `DORL_ASSERT(credit_used_once, cred_give_i |-> !q.credit)
  // a take arrives a cycle after the move, when a tag update taken meanwhile may hold the response
  `DORL_ASSERT(rsp_take_ready, crsp_take_i || lrsp_take_i |-> $past(rsp_ready) && q.credit)
  `DORL_ASSERT(free_without_credit, release_now |-> !q.credit)
  `DORL_ASSERT(free_after_data_events, release_now |-> q.dop_out == '0 && !q.in_slot)
  `DORL_ASSERT(outputs_follow_state, out_q == outputs_of(q, rd_tried_q, rsp_slot_q))

  logic unused_rsp_fields;
  assign unused_rsp_fields = ^{status.access_done, status.effect_done, tp_rsp_i.trk,
                               tp_rsp_i.victim_tag, tp_rsp_i.victim_part, tp_rsp_i.ways,
                               tp_rsp_i.credit, tp_rsp_i.port};

`ifdef DORL_ASSERT_ON
  localparam int unsigned LiveBound = 1 << 20;
  int unsigned live_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_count_q <= 0;
    end else if (q.state == StIdle) begin
      live_count_q <= 0;
    end else begin
      live_count_q <= live_count_q + 1;
    end
  end

  `DORL_ASSERT(freed_in_bound, live_count_q < LiveBound)
`endif

endmodule
