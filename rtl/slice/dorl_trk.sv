`include "dorl_assert.svh"

module dorl_trk
  import dorl_pkg::*;
  import dorl_trk_entry_pkg::adm_flags_t;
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

    output logic adm_valid_o,
    output trk_id_t adm_trk_o,
    output logic adm_wr_valid_o,
    output trk_id_t adm_wr_trk_o,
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
    input logic lrsp_read_i,
    input trk_id_t lrsp_read_trk_i,
    input logic [NumPorts-1:0] rsp_free_i,
    input logic [NumPorts-1:0] grant_sent_i,
    input trk_id_t [NumPorts-1:0] grant_sent_trk_i,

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

  logic [NumTrk-1:0] tp_fill_want;
  logic [NumTrk-1:0] tp_replay_want;
  logic [NumTrk-1:0] tp_wait;
  tp_kind_e [NumTrk-1:0] tp_kind;
  tag_state_e [NumTrk-1:0] tp_state;
  logic [NumTrk-1:0] tp_dirty;
  logic [NumTrk-1:0] tp_poison;
  logic [NumTrk-1:0] dop_want;
  data_op_e [NumTrk-1:0] dop_kind;
  logic [NumTrk-1:0] dop_poison;
  logic [NumTrk-1:0] mreq_want;
  logic [NumTrk-1:0] nreq_want;
  logic [NumTrk-1:0] nreq_poison;
  logic [NumPorts-1:0][NumTrk-1:0] cred_want;
  logic [NumTrk-1:0] credit;
  logic [NumTrk-1:0] crsp_want;
  logic [NumTrk-1:0] lrsp_want;
  rsp_kind_e [NumTrk-1:0] rsp_kind;
  rsp_status_e [NumTrk-1:0] rsp_status;
  logic [NumTrk-1:0] rsp_poison;
  logic [NumTrk-1:0] mrel_want;
  logic [NumTrk-1:0] notice_want;
  logic [NumTrk-1:0] drop_want;
  logic [NumTrk-1:0] active;
  logic [NumTrk-1:0] undecided;
  logic [NumTrk-1:0] in_pipe;
  logic [NumTrk-1:0] hold;
  logic [NumTrk-1:0] write_class;
  line_op_e [NumTrk-1:0] op;
  logic [NumTrk-1:0] full;
  logic [NumTrk-1:0][PortW-1:0] port;
  logic [NumTrk-1:0] free;
  logic [NumTrk-1:0] busy;
  logic [NumTrk-1:0] vic_live;
  logic [NumTrk-1:0] fill_owner;
  logic [NumTrk-1:0][WayW-1:0] way;
  line_addr_t [NumTrk-1:0] addr;

  logic [NumTrk-1:0] tp_take;
  logic [NumTrk-1:0] dop_take;
  logic dop_take_rsp;
  logic [NumTrk-1:0] dop_acc;
  logic [NumTrk-1:0] mreq_take;
  logic [NumTrk-1:0] nreq_take;
  logic [NumPorts-1:0][1:0] look_credit;
  logic [NumPorts-1:0] look_take;
  logic [NumTrk-1:0] cred_give;
  logic [NumTrk-1:0] crsp_take;
  logic [NumTrk-1:0] lrsp_take;
  logic [NumTrk-1:0] rsp_acc;
  logic [NumTrk-1:0] evt_take;
  logic evt_take_mrel;
  logic evt_take_notice;
  logic evt_take_drop;

  adm_flags_t adm_flags;
  logic adm_wr_valid;
  trk_id_t adm_wr_trk;
  logic [NumTrk-1:0] issue_ok;
  logic [NumTrk-1:0] wake;
  logic [NumTrk-1:0] merge_load;
  trk_id_t merge_owner;
  logic [NumTrk-1:0] merge_owner_hits;
  logic [NumPorts-1:0] ctrl_valid;
  line_rsp_t [NumPorts-1:0] ctrl;
  logic [NumPorts-1:0] ctrl_pop;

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
      .adm_flags_o(adm_flags),
      .adm_valid_o(adm_valid_o),
      .adm_trk_o(adm_trk_o),
      .adm_wr_valid_o(adm_wr_valid),
      .adm_wr_trk_o(adm_wr_trk),
      .ctrl_valid_o(ctrl_valid),
      .ctrl_o(ctrl),
      .ctrl_pop_i(ctrl_pop),
      .grant_sent_i(grant_sent_i),
      .grant_sent_trk_i(grant_sent_trk_i),
      .acc_trk_o(acc_trk_o),
      .acc_rsp_o(acc_rsp_o),
      .rsv_timeout_o(rsv_timeout_o),
      .rsv_timeout_count_o(rsv_timeout_count_o)
  );

  dorl_trk_adm u_adm (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid_i),
      .req_i(req_i),
      .adm_flags_i(adm_flags),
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
      .tp_rsp_valid_i(tp_rsp_valid_i),
      .tp_rsp_i(tp_rsp_i),
      .merge_load_o(merge_load),
      .merge_owner_hits_o(merge_owner_hits),
      .merge_owner_o(merge_owner),
      .sop_open_valid_i(sop_open_valid_i),
      .sop_open_slot_i(sop_open_slot_i),
      .sop_open_set_i(sop_open_set_i),
      .sop_active_i(sop_active_i),
      .sop_set_i(sop_set_i),
      .sop_older_o(sop_older_o)
  );

  dorl_trk_ent u_ent (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_valid_i(req_valid_i),
      .req_i(req_i),
      .adm_flags_i(adm_flags),
      .wake_i(wake),
      .addr_i(addr),
      .merge_load_i(merge_load),
      .merge_owner_i(merge_owner),
      .merge_owner_hits_i(merge_owner_hits),
      .tp_rsp_valid_i(tp_rsp_valid_i),
      .tp_rsp_i(tp_rsp_i),
      .devt_valid_i(devt_valid_i),
      .devt_i(devt_i),
      .fevt_valid_i(fevt_valid_i),
      .fevt_i(fevt_i),
      .nevt_valid_i(nevt_valid_i),
      .nevt_i(nevt_i),
      .tp_take_i(tp_take),
      .dop_take_i(dop_take),
      .dop_take_rsp_i(dop_take_rsp),
      .dop_acc_i(dop_acc),
      .mreq_take_i(mreq_take),
      .nreq_take_i(nreq_take),
      .cred_give_i(cred_give),
      .crsp_take_i(crsp_take),
      .lrsp_take_i(lrsp_take),
      .rsp_acc_i(rsp_acc),
      .evt_take_i(evt_take),
      .evt_take_mrel_i(evt_take_mrel),
      .evt_take_notice_i(evt_take_notice),
      .evt_take_drop_i(evt_take_drop),
      .tp_fill_want_o(tp_fill_want),
      .tp_replay_want_o(tp_replay_want),
      .tp_wait_o(tp_wait),
      .tp_kind_o(tp_kind),
      .tp_state_o(tp_state),
      .tp_dirty_o(tp_dirty),
      .tp_poison_o(tp_poison),
      .dop_want_o(dop_want),
      .dop_kind_o(dop_kind),
      .dop_poison_o(dop_poison),
      .mreq_want_o(mreq_want),
      .nreq_want_o(nreq_want),
      .nreq_poison_o(nreq_poison),
      .cred_want_o(cred_want),
      .credit_o(credit),
      .crsp_want_o(crsp_want),
      .lrsp_want_o(lrsp_want),
      .rsp_kind_o(rsp_kind),
      .rsp_status_o(rsp_status),
      .rsp_poison_o(rsp_poison),
      .mrel_want_o(mrel_want),
      .notice_want_o(notice_want),
      .drop_want_o(drop_want),
      .active_o(active),
      .undecided_o(undecided),
      .in_pipe_o(in_pipe),
      .hold_o(hold),
      .write_class_o(write_class),
      .op_o(op),
      .full_o(full),
      .port_o(port),
      .free_o(free),
      .busy_o(busy),
      .vic_live_o(vic_live),
      .fill_owner_o(fill_owner),
      .way_o(way),
      .busy_way_o(busy_o)
  );

  dorl_trk_req u_req (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i(slice_id_i),
      .req_valid_i(req_valid_i),
      .req_i(req_i),
      .adm_flags_i(adm_flags),
      .lbuf_poison_i(lbuf_poison_i),
      .hold_i(hold),
      .addr_i(addr),
      .sop_open_valid_i(sop_open_valid_i),
      .sop_open_set_i(sop_open_set_i),
      .sop_active_i(sop_active_i),
      .sop_set_i(sop_set_i),
      .tp_req_valid_o(tp_req_valid_o),
      .tp_req_o(tp_req_o),
      .tp_req_ready_i(tp_req_ready_i),
      .tp_rsp_valid_i(tp_rsp_valid_i),
      .tp_rsp_i(tp_rsp_i),
      .dop_valid_o(dop_valid_o),
      .dop_o(dop_o),
      .dop_ready_i(dop_ready_i),
      .mreq_valid_o(mreq_valid_o),
      .mreq_o(mreq_o),
      .mreq_ready_i(mreq_ready_i),
      .nreq_valid_o(nreq_valid_o),
      .nreq_o(nreq_o),
      .nreq_ready_i(nreq_ready_i),
      .tp_fill_want_i(tp_fill_want),
      .tp_replay_want_i(tp_replay_want),
      .tp_wait_i(tp_wait),
      .issue_ok_i(issue_ok),
      .tp_kind_i(tp_kind),
      .tp_state_i(tp_state),
      .tp_dirty_i(tp_dirty),
      .tp_poison_i(tp_poison),
      .dop_want_i(dop_want),
      .dop_kind_i(dop_kind),
      .dop_poison_i(dop_poison),
      .credit_i(credit),
      .mreq_want_i(mreq_want),
      .nreq_want_i(nreq_want),
      .nreq_poison_i(nreq_poison),
      .op_i(op),
      .full_i(full),
      .port_i(port),
      .way_i(way),
      .look_credit_i(look_credit),
      .look_take_o(look_take),
      .tp_take_o(tp_take),
      .dop_take_o(dop_take),
      .dop_take_rsp_o(dop_take_rsp),
      .dop_acc_o(dop_acc),
      .mreq_take_o(mreq_take),
      .nreq_take_o(nreq_take)
  );

  dorl_trk_rsp u_rsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i(slice_id_i),
      .adm_wr_valid_i(adm_wr_valid),
      .adm_wr_trk_i(adm_wr_trk),
      .req_i(req_i),
      .tp_rsp_valid_i(tp_rsp_valid_i),
      .tp_rsp_i(tp_rsp_i),
      .crsp_valid_o(crsp_valid_o),
      .crsp_o(crsp_o),
      .crsp_ready_i(crsp_ready_i),
      .lrsp_req_valid_o(lrsp_req_valid_o),
      .lrsp_req_o(lrsp_req_o),
      .lrsp_req_ready_i(lrsp_req_ready_i),
      .lrsp_read_i(lrsp_read_i),
      .lrsp_read_trk_i(lrsp_read_trk_i),
      .rsp_free_i(rsp_free_i),
      .mrel_valid_o(mrel_valid_o),
      .mrel_o(mrel_o),
      .notice_valid_o(notice_valid_o),
      .notice_o(notice_o),
      .stash_drop_o(stash_drop_o),
      .ctrl_valid_i(ctrl_valid),
      .ctrl_i(ctrl),
      .ctrl_pop_o(ctrl_pop),
      .cred_want_i(cred_want),
      .crsp_want_i(crsp_want),
      .lrsp_want_i(lrsp_want),
      .rsp_kind_i(rsp_kind),
      .rsp_status_i(rsp_status),
      .rsp_poison_i(rsp_poison),
      .mrel_want_i(mrel_want),
      .notice_want_i(notice_want),
      .drop_want_i(drop_want),
      .port_i(port),
      .look_credit_o(look_credit),
      .look_take_i(look_take),
      .cred_give_o(cred_give),
      .crsp_take_o(crsp_take),
      .lrsp_take_o(lrsp_take),
      .rsp_acc_o(rsp_acc),
      .evt_take_o(evt_take),
      .evt_take_mrel_o(evt_take_mrel),
      .evt_take_notice_o(evt_take_notice),
      .evt_take_drop_o(evt_take_drop)
  );

  assign adm_wr_valid_o = adm_wr_valid;
  assign adm_wr_trk_o = adm_wr_trk;

  `DORL_ASSERT_KNOWN(req_valid_known, req_valid_i)
  `DORL_ASSERT(no_request_before_init, req_valid_i |-> init_done_i)

`ifdef DORL_ASSERT_ON
  // Every block decides the admission on its own, so the entry that goes active must be the one
  // that the retry unit counted, with the address of that request in the CAM.
  logic [NumTrk-1:0] active_prev_q;
  line_addr_t req_addr_prev_q;
  logic [NumTrk-1:0] adm_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_prev_q <= '0;
    end else begin
      active_prev_q <= active;
    end
  end

  always_ff @(posedge clk_i) begin
    req_addr_prev_q <= req_i.addr;
  end

  always_comb begin
    adm_expected = '0;
    if (adm_wr_valid) begin
      adm_expected[adm_wr_trk] = 1'b1;
    end
  end

  `DORL_ASSERT(admitted_entry_counted, (active & ~active_prev_q) == adm_expected)
  `DORL_ASSERT(admitted_line_in_cam, adm_wr_valid |-> addr[adm_wr_trk] == req_addr_prev_q)

  // no memory read or no-allocate write of a line whose victim data is still on its way
  logic victim_we;
  logic mreq_vic_clash;
  logic nreq_vic_clash;
  logic [NumTrk-1:0][SetW-1:0] vic_set;
  logic [NumTrk-1:0][TagW-1:0] vic_tag;
  logic [SetW+TagW-1:0] mreq_line;
  logic [SetW+TagW-1:0] nreq_line;
  logic [NumTrk-1:0][TagW-1:0] vtag_q;

  assign victim_we = tp_rsp_valid_i && (32'(tp_rsp_i.trk) < NumTrk) &&
      (tp_rsp_i.result == TpMissAlloc);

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
