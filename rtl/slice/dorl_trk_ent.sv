`include "dorl_assert.svh"

module dorl_trk_ent
  import dorl_pkg::*;
  import dorl_trk_entry_pkg::adm_flags_t;
  import dorl_trk_entry_pkg::adm_new_of;
  import dorl_trk_entry_pkg::adm_rsv_of;
(
    input logic clk_i,
    input logic rst_ni,

    input logic req_valid_i,
    input line_req_t req_i,
    input adm_flags_t adm_flags_i,

    input logic [NumTrk-1:0] wake_i,
    input line_addr_t [NumTrk-1:0] addr_i,
    input logic [NumTrk-1:0] merge_load_i,
    input trk_id_t merge_owner_i,
    input logic [NumTrk-1:0] merge_owner_hits_i,

    input logic tp_rsp_valid_i,
    input tp_rsp_t tp_rsp_i,
    input logic devt_valid_i,
    input data_evt_t devt_i,
    input logic fevt_valid_i,
    input fill_evt_t fevt_i,
    input logic nevt_valid_i,
    input nalloc_evt_t nevt_i,

    input logic [NumTrk-1:0] tp_take_i,
    input logic [NumTrk-1:0] dop_take_i,
    input logic dop_take_rsp_i,
    input logic [NumTrk-1:0] dop_acc_i,
    input logic [NumTrk-1:0] mreq_take_i,
    input logic [NumTrk-1:0] nreq_take_i,
    input logic [NumTrk-1:0] cred_give_i,
    input logic [NumTrk-1:0] crsp_take_i,
    input logic [NumTrk-1:0] lrsp_take_i,
    input logic [NumTrk-1:0] rsp_acc_i,
    input logic [NumTrk-1:0] evt_take_i,
    input logic evt_take_mrel_i,
    input logic evt_take_notice_i,
    input logic evt_take_drop_i,

    output logic [NumTrk-1:0] tp_fill_want_o,
    output logic [NumTrk-1:0] tp_replay_want_o,
    output logic [NumTrk-1:0] tp_wait_o,
    output tp_kind_e [NumTrk-1:0] tp_kind_o,
    output tag_state_e [NumTrk-1:0] tp_state_o,
    output logic [NumTrk-1:0] tp_dirty_o,
    output logic [NumTrk-1:0] tp_poison_o,
    output logic [NumTrk-1:0] dop_want_o,
    output data_op_e [NumTrk-1:0] dop_kind_o,
    output logic [NumTrk-1:0] dop_poison_o,
    output logic [NumTrk-1:0] mreq_want_o,
    output logic [NumTrk-1:0] nreq_want_o,
    output logic [NumTrk-1:0] nreq_poison_o,
    output logic [NumPorts-1:0][NumTrk-1:0] cred_want_o,
    output logic [NumTrk-1:0] credit_o,
    output logic [NumTrk-1:0] crsp_want_o,
    output logic [NumTrk-1:0] lrsp_want_o,
    output rsp_kind_e [NumTrk-1:0] rsp_kind_o,
    output rsp_status_e [NumTrk-1:0] rsp_status_o,
    output logic [NumTrk-1:0] rsp_poison_o,
    output logic [NumTrk-1:0] mrel_want_o,
    output logic [NumTrk-1:0] notice_want_o,
    output logic [NumTrk-1:0] drop_want_o,

    output logic [NumTrk-1:0] active_o,
    output logic [NumTrk-1:0] undecided_o,
    output logic [NumTrk-1:0] in_pipe_o,
    output logic [NumTrk-1:0] hold_o,
    output logic [NumTrk-1:0] write_class_o,
    output line_op_e [NumTrk-1:0] op_o,
    output logic [NumTrk-1:0] full_o,
    output logic [NumTrk-1:0][PortW-1:0] port_o,
    output logic [NumTrk-1:0] free_o,
    output logic [NumTrk-1:0] busy_o,
    output logic [NumTrk-1:0] vic_live_o,
    output logic [NumTrk-1:0] fill_owner_o,
    output logic [NumTrk-1:0][WayW-1:0] way_o,
    output busy_way_t [NumTrk-1:0] busy_way_o
);

  logic trk_rsp_valid;
  logic [NumTrk-1:0] adm_sel;
  logic [NumTrk-1:0] tp_evt;
  logic [NumTrk-1:0] devt_sel;
  logic [NumTrk-1:0] fevt_sel;
  logic [NumTrk-1:0] nevt_sel;
  logic [NumTrk-1:0] is_read;
  logic [NumTrk-1:0] fill_written;
  logic [NumTrk-1:0] fill_err;
  logic [NumTrk-1:0] fill_poison;
  logic [NumTrk-1:0] written_rise;
  logic [NumTrk-1:0][1:0] err_rise;
  logic [NumTrk-1:0][NumPorts-1:0] cred_want;
  logic adm_full;

  // results and data events of set-level steps carry numbers from SopTrkBase up
  assign trk_rsp_valid = tp_rsp_valid_i && (32'(tp_rsp_i.trk) < NumTrk);
  assign adm_full = &req_i.mask;

  // admission from the registered flags of the retry unit
  logic adm_new;
  logic [NumTrk-1:0] adm_rsv;

  assign adm_new = adm_new_of(req_valid_i, req_i.op, req_i.admit, req_i.port, adm_flags_i);
  assign adm_rsv = adm_rsv_of(req_valid_i, req_i.op, req_i.admit, req_i.port, req_i.src,
                        req_i.txn[TxnW-1], adm_flags_i);
  assign adm_sel = (adm_new ? adm_flags_i.next : '0) | adm_rsv;

  // event routing
  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      tp_evt[n] = trk_rsp_valid && (tp_rsp_i.trk == trk_id_t'(n));
      devt_sel[n] = devt_valid_i && (devt_i.trk == trk_id_t'(n));
      fevt_sel[n] = fevt_valid_i && (fevt_i.trk == trk_id_t'(n));
      nevt_sel[n] = nevt_valid_i && (nevt_i.trk == trk_id_t'(n));
    end
  end

  // Each entry gets its own copy of the result, gated with its select. The result port then
  // drives logic of this block, where synthesis can buffer it, instead of the pins of every entry.
  tp_rsp_t [NumTrk-1:0] tp_rsp_sel;

  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      tp_rsp_sel[n] = tp_evt[n] ? tp_rsp_i : '0;
    end
  end

  // fill progress of owners, sampled once at a merge load and broadcast as events after it
  logic merge_written;
  logic merge_err;
  logic merge_poison;
  logic written_evt_q;
  trk_id_t written_evt_trk_q;
  logic written_evt_poison_q;
  logic [1:0] err_evt_q;
  trk_id_t [1:0] err_evt_trk_q;
  logic [1:0][NumTrk-1:0] err_rise_by_src;

  assign merge_written = |(merge_owner_hits_i & fill_written);
  assign merge_err = |(merge_owner_hits_i & fill_err);
  assign merge_poison = |(merge_owner_hits_i & fill_poison);

  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      err_rise_by_src[0][n] = err_rise[n][0];
      err_rise_by_src[1][n] = err_rise[n][1];
    end
  end

  // the rise flags are registered in the entries, and at most one of each kind is set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_evt_q <= 1'b0;
      written_evt_trk_q <= '0;
      written_evt_poison_q <= 1'b0;
      err_evt_q <= '0;
      err_evt_trk_q <= '0;
    end else begin
      written_evt_q <= |written_rise;
      written_evt_trk_q <= index_of(written_rise);
      written_evt_poison_q <= |(written_rise & fill_poison);
      for (int e = 0; e < 2; e++) begin
        err_evt_q[e] <= |err_rise_by_src[e];
        err_evt_trk_q[e] <= index_of(err_rise_by_src[e]);
      end
    end
  end

  for (genvar n = 0; n < NumTrk; n++) begin : g_entry
    dorl_trk_entry u_entry (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .adm_i(adm_sel[n]),
        .adm_op_i(req_i.op),
        .adm_full_i(adm_full),
        .adm_poison_i(req_i.poison),
        .adm_port_i(req_i.port),
        .wake_i(wake_i[n]),
        .tp_fill_want_o(tp_fill_want_o[n]),
        .tp_replay_want_o(tp_replay_want_o[n]),
        .tp_wait_o(tp_wait_o[n]),
        .tp_kind_o(tp_kind_o[n]),
        .tp_state_o(tp_state_o[n]),
        .tp_dirty_o(tp_dirty_o[n]),
        .tp_poison_o(tp_poison_o[n]),
        .tp_take_i(tp_take_i[n]),
        .tp_rsp_valid_i(tp_evt[n]),
        .tp_rsp_i(tp_rsp_sel[n]),
        .merge_load_i(merge_load_i[n]),
        .merge_owner_i(merge_owner_i),
        .merge_written_i(merge_written),
        .merge_err_i(merge_err),
        .merge_poison_i(merge_poison),
        .dop_want_o(dop_want_o[n]),
        .dop_kind_o(dop_kind_o[n]),
        .dop_poison_o(dop_poison_o[n]),
        .dop_take_i(dop_take_i[n]),
        .dop_acc_i(dop_acc_i[n]),
        .dop_rsp_i(dop_take_rsp_i),
        .devt_valid_i(devt_sel[n]),
        .devt_status_i(devt_i.status),
        .mreq_want_o(mreq_want_o[n]),
        .mreq_take_i(mreq_take_i[n]),
        .fevt_valid_i(fevt_sel[n]),
        .fevt_status_i(fevt_i.status),
        .fevt_dec_err_i(fevt_i.dec_err),
        .nreq_want_o(nreq_want_o[n]),
        .nreq_poison_o(nreq_poison_o[n]),
        .nreq_take_i(nreq_take_i[n]),
        .nevt_valid_i(nevt_sel[n]),
        .nevt_status_i(nevt_i.status),
        .cred_want_o(cred_want[n]),
        .cred_give_i(cred_give_i[n]),
        .credit_o(credit_o[n]),
        .crsp_want_o(crsp_want_o[n]),
        .lrsp_want_o(lrsp_want_o[n]),
        .rsp_kind_o(rsp_kind_o[n]),
        .rsp_status_o(rsp_status_o[n]),
        .rsp_poison_o(rsp_poison_o[n]),
        .crsp_take_i(crsp_take_i[n]),
        .lrsp_take_i(lrsp_take_i[n]),
        .rsp_acc_i(rsp_acc_i[n]),
        .mrel_want_o(mrel_want_o[n]),
        .notice_want_o(notice_want_o[n]),
        .drop_want_o(drop_want_o[n]),
        .evt_take_i(evt_take_i[n]),
        .evt_take_mrel_i(evt_take_mrel_i),
        .evt_take_notice_i(evt_take_notice_i),
        .evt_take_drop_i(evt_take_drop_i),
        .written_evt_valid_i(written_evt_q),
        .written_evt_trk_i(written_evt_trk_q),
        .written_evt_poison_i(written_evt_poison_q),
        .err_evt_valid_i(err_evt_q),
        .err_evt_trk_i(err_evt_trk_q),
        .fill_owner_o(fill_owner_o[n]),
        .fill_written_o(fill_written[n]),
        .fill_err_o(fill_err[n]),
        .fill_poison_o(fill_poison[n]),
        .fill_written_rise_o(written_rise[n]),
        .fill_err_rise_o(err_rise[n]),
        .active_o(active_o[n]),
        .undecided_o(undecided_o[n]),
        .in_pipe_o(in_pipe_o[n]),
        .hold_o(hold_o[n]),
        .write_class_o(write_class_o[n]),
        .is_read_o(is_read[n]),
        .op_o(op_o[n]),
        .full_o(full_o[n]),
        .port_o(port_o[n]),
        .free_o(free_o[n]),
        .busy_o(busy_o[n]),
        .vic_live_o(vic_live_o[n]),
        .way_o(way_o[n])
    );
  end

  // credit requests grouped by port
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int n = 0; n < NumTrk; n++) begin
        cred_want_o[p][n] = cred_want[n][p];
      end
    end
  end

  // busy ways toward the tag pipeline
  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      busy_way_o[n].valid = busy_o[n];
      busy_way_o[n].set   = set_of(addr_i[n]);
      busy_way_o[n].way   = way_o[n];
    end
  end

  // checks
  `DORL_ASSERT_KNOWN(tp_rsp_valid_known, tp_rsp_valid_i)
  `DORL_ASSERT_KNOWN(devt_valid_known, devt_valid_i)
  `DORL_ASSERT_KNOWN(fevt_valid_known, fevt_valid_i)
  `DORL_ASSERT_KNOWN(nevt_valid_known, nevt_valid_i)
  `DORL_ASSERT(one_written_rise, $onehot0(written_rise))
  `DORL_ASSERT(one_err_rise_by_tag, $onehot0(err_rise_by_src[0]))
  `DORL_ASSERT(one_err_rise_by_fill, $onehot0(err_rise_by_src[1]))
  `DORL_ASSERT(one_merge_load, $onehot0(merge_load_i))
  `DORL_ASSERT(take_once_per_cycle, $onehot0(dop_take_i))
  `DORL_ASSERT(one_admission, $onehot0(adm_sel))

`ifdef DORL_ASSERT_ON
  logic busy_clash;

  // two trackers share a busy way only when both read it
  always_comb begin
    busy_clash = 1'b0;
    for (int a = 0; a < NumTrk; a++) begin
      for (int b = a + 1; b < NumTrk; b++) begin
        if (busy_o[a] && busy_o[b] && way_o[a] == way_o[b] &&
            set_of(addr_i[a]) == set_of(addr_i[b]) && !(is_read[a] && is_read[b])) begin
          busy_clash = 1'b1;
        end
      end
    end
  end

  `DORL_ASSERT(busy_ways_disjoint, !busy_clash)
`endif

  logic unused_req;
  assign unused_req = ^{req_i.addr, req_i.part, req_i.data, req_i.stash_tgt, req_i.txn,
                        adm_flags_i.next_idx};

endmodule
