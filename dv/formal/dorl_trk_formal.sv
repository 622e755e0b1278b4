module dorl_trk_formal
  import dorl_pkg::*;
(
    input logic clk_i,

    // request choice
    input logic [NumPorts-1:0] want_i,
    input line_op_e [NumPorts-1:0] op_i,
    input admit_e [NumPorts-1:0] admit_i,
    input logic [NumPorts-1:0] tag_bit_i,
    input logic [NumPorts-1:0][SetW-1:0] set_i,
    input logic [NumPorts-1:0] full_i,
    input logic [NumPorts-1:0] poison_i,

    // environment choices
    input logic tp_ready_i,
    input tp_result_e tp_result_i,
    input logic tp_alloc_i,
    input logic [WayW-1:0] tp_way_i,
    input logic [NumSets-1:0][NumWays-1:0] arr_valid_i,
    input logic [NumSets-1:0] arr_tag_i,
    input logic [NumSets-1:0][NumWays-1:0] arr_dirty_i,
    input logic dop_ready_i,
    input logic hop_ready_i,
    input logic mreq_ready_i,
    input logic fevt_fail_i,
    input logic nreq_ready_i,
    input logic nevt_fail_i,
    input logic crsp_ready_i,
    input logic lrsp_ready_i,
    input logic lrsp_read_i,
    input trk_id_t lrsp_read_trk_i,
    input logic [NumPorts-1:0] rsp_leave_i,
    input logic sop_open_i,
    input logic [SopW-1:0] sop_slot_i,
    input logic [SetW-1:0] sop_set_i,
    input logic [NumSop-1:0] sop_close_i
);

  localparam int unsigned TxnSlots = 16;
  localparam int unsigned TxnSlotW = $clog2(TxnSlots);
  localparam int unsigned AgeW = 8;
`ifdef WAIT_ONLY
  localparam bit WaitOnly = 1'b1;
  localparam int unsigned TrkLimit = (NumTrk > 3) ? 3 : NumTrk;
`else
  // one tracker per port, so a second request of a port is retried at once
  localparam bit WaitOnly = 1'b0;
  localparam int unsigned TrkLimit = 1;
`endif
`ifdef ONE_SET
  // every request and step goes to set 0, whose two lines then collide on every request
  localparam bit OneSet = 1'b1;
`else
  localparam bit OneSet = 1'b0;
`endif
  localparam int unsigned RsvTimeout = 6;
  localparam int unsigned TpLatency = 3;
  localparam int unsigned DataLatency = 2;
  localparam int unsigned CountW = 4;

  // latencies that the environment keeps
`ifdef DORL_FORMAL_SMALL
  // at two trackers the memory and the tag pipeline take every request and memory answers a
  // cycle after it, so that the proofs reach deeper
  localparam bit FastEnv = 1'b1;
  localparam int unsigned MemBound = 0;
`else
  localparam bit FastEnv = 1'b0;
  localparam int unsigned MemBound = 1;
`endif
  localparam int unsigned RspBound = 2;
  // bounds that the design must keep, under the bounded environment of PROGRESS
  localparam int unsigned QuietAfter = 8;
  localparam int unsigned AnswerBound = 28;
  localparam int unsigned GrantBound = 16;

  logic rst_ni;
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  cfg_glb_t cfg;
  always_comb begin
    cfg = '0;
    cfg.part_count = (PartW + 1)'(2);
    cfg.trk_limit = (TrkW + 1)'(TrkLimit);
    cfg.rsv_timeout = 16'(RsvTimeout);
  end

  // dut ports
  logic req_valid;
  line_req_t req;
  logic [NumPorts-1:0] acc_trk;
  logic [NumPorts-1:0] acc_rsp;
  logic adm_valid;
  trk_id_t adm_trk;
  logic tp_req_valid;
  tp_req_t tp_req;
  logic tp_rsp_valid;
  tp_rsp_t tp_rsp;
  logic dop_valid;
  data_op_t dop;
  logic dop_ready;
  logic devt_valid;
  data_evt_t devt;
  busy_way_t [NumTrk-1:0] busy;
  logic crsp_valid;
  line_rsp_t crsp;
  logic lrsp_valid;
  lbuf_rsp_req_t lrsp;
  logic lrsp_read;
  logic [NumPorts-1:0] rsp_free;
  logic [NumPorts-1:0] grant_sent;
  trk_id_t [NumPorts-1:0] grant_sent_trk;
  logic mreq_valid;
  mem_req_t mreq;
  logic fevt_valid;
  fill_evt_t fevt;
  logic nreq_valid;
  nalloc_req_t nreq;
  logic nevt_valid;
  nalloc_evt_t nevt;
  logic rsv_timeout;
  logic sop_open_valid;
  logic [NumSop-1:0] sop_active;
  logic [NumSop-1:0][SetW-1:0] sop_set;
  logic [NumSop-1:0] sop_older;

  dorl_trk u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i('0),
      .cfg_i(cfg),
      .init_done_i(1'b1),
      .req_valid_i(req_valid),
      .req_i(req),
      .acc_trk_o(acc_trk),
      .acc_rsp_o(acc_rsp),
      .adm_valid_o(adm_valid),
      .adm_trk_o(adm_trk),
      .adm_wr_valid_o(),
      .adm_wr_trk_o(),
      .lbuf_poison_i('0),
      .tp_req_valid_o(tp_req_valid),
      .tp_req_o(tp_req),
      .tp_req_ready_i(tp_ready_i),
      .tp_rsp_valid_i(tp_rsp_valid),
      .tp_rsp_i(tp_rsp),
      .busy_o(busy),
      .dop_valid_o(dop_valid),
      .dop_o(dop),
      .dop_ready_i(dop_ready),
      .devt_valid_i(devt_valid),
      .devt_i(devt),
      .crsp_valid_o(crsp_valid),
      .crsp_o(crsp),
      .crsp_ready_i(crsp_ready_i),
      .lrsp_req_valid_o(lrsp_valid),
      .lrsp_req_o(lrsp),
      .lrsp_req_ready_i(lrsp_ready_i),
      .lrsp_read_i(lrsp_read),
      .lrsp_read_trk_i(lrsp_read_trk_i),
      .rsp_free_i(rsp_free),
      .grant_sent_i(grant_sent),
      .grant_sent_trk_i(grant_sent_trk),
      .mreq_valid_o(mreq_valid),
      .mreq_o(mreq),
      .mreq_ready_i(mreq_ready_i),
      .fevt_valid_i(fevt_valid),
      .fevt_i(fevt),
      .nreq_valid_o(nreq_valid),
      .nreq_o(nreq),
      .nreq_ready_i(nreq_ready_i),
      .nevt_valid_i(nevt_valid),
      .nevt_i(nevt),
      .mrel_valid_o(),
      .mrel_o(),
      .notice_valid_o(),
      .notice_o(),
      .stash_drop_o(),
      .rsv_timeout_o(rsv_timeout),
      .rsv_timeout_count_o(),
      .sop_open_valid_i(sop_open_valid),
      .sop_open_slot_i(sop_slot_i),
      .sop_open_set_i(sop_set_i),
      .sop_active_i(sop_active),
      .sop_set_i(sop_set),
      .sop_older_o(sop_older)
  );

  // shadow of the trackers, kept from the ports
  logic [NumTrk-1:0] freed;
  logic [NumTrk-1:0] live_q;
  logic [NumTrk-1:0] undecided_q;
  logic [NumTrk-1:0][NumTrk-1:0] older_q;
  line_addr_t [NumTrk-1:0] line_q;
  logic [NumTrk-1:0] write_class_q;
  logic [NumTrk-1:0][PortW-1:0] port_q;
  logic [NumTrk-1:0][TxnSlotW-1:0] txn_q;
  logic [NumTrk-1:0][AgeW-1:0] age_q;
  logic [NumTrk-1:0][NumSop-1:0] behind_sop_q;

  // requests waiting for an answer, by transaction number
  logic [TxnSlots-1:0] wait_q;
  logic [TxnSlots-1:0] may_retry_q;
  logic [TxnSlots-1:0] refused_q;
  logic [TxnSlotW-1:0] next_txn_q;

  // reservations held by each port (one source per port)
  localparam int unsigned HeldSlots = 2;
  logic [NumPorts-1:0][CountW-1:0] pending_q;
  logic [NumPorts-1:0][CountW-1:0] rsv_q;
  logic [NumPorts-1:0][HeldSlots-1:0] held_gen_q;
  logic [NumPorts-1:0][AgeW-1:0] grant_wait_q;
  logic [CountW-1:0] rsv_total;

  // crossbar register
  logic pick_valid;
  logic [PortW-1:0] pick_port;
  logic xreg_valid_q;
  line_req_t xreg_q;

  // a resend in the crossbar register has not yet used its reservation
  logic [NumPorts-1:0] resend_sent;
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      resend_sent[p] = xreg_valid_q && xreg_q.admit == AdmitReserved && xreg_q.port == PortW'(p);
    end
  end

  // under PROGRESS the requesters stop after QuietAfter cycles, so every wait has an end
  logic [AgeW-1:0] cycle_q;
  logic quiet;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end
`ifdef PROGRESS
  assign quiet = (cycle_q >= AgeW'(QuietAfter));
`else
  assign quiet = 1'b0;
`endif

  always_comb begin
    pick_valid = 1'b0;
    pick_port  = '0;
    for (int p = NumPorts - 1; p >= 0; p--) begin
      if (want_i[p] && !quiet && !wait_q[next_txn_q] &&
          ((admit_i[p] == AdmitWait) ? acc_trk[p] : acc_rsp[p]) &&
          (op_i[p] inside {OpRead, OpWrite, OpClean, OpCleanInv, OpInv}) &&
          (admit_i[p] != AdmitReserved || rsv_q[p] > CountW'(resend_sent[p])) &&
          (!WaitOnly || admit_i[p] == AdmitWait) &&
          (admit_i[p] inside {AdmitRetry, AdmitWait, AdmitReserved})) begin
        pick_valid = 1'b1;
        pick_port  = PortW'(p);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xreg_valid_q <= 1'b0;
      xreg_q <= '0;
      next_txn_q <= '0;
    end else begin
      xreg_valid_q <= pick_valid;
      if (pick_valid) begin
        xreg_q <= '0;
        xreg_q.op <= op_i[pick_port];
        xreg_q.admit <= admit_i[pick_port];
        xreg_q.addr[LineAddrW-1] <= tag_bit_i[pick_port];
        // two sets of two lines each, so lines and sets collide often
        xreg_q.addr[InterleaveW+:SetW] <= OneSet ? '0 : SetW'(set_i[pick_port][0]);
        // a partial write takes byte 0 only, the data is not looked at
        xreg_q.mask <= full_i[pick_port] ? '1 : line_mask_t'(1);
        xreg_q.poison <= poison_i[pick_port];
        xreg_q.port <= pick_port;
        xreg_q.txn <= TxnW'(next_txn_q);
        // a resend returns the generation of the oldest grant its port holds
        if (admit_i[pick_port] == AdmitReserved) begin
          xreg_q.txn[TxnW-1] <= held_gen_q[pick_port][resend_sent[pick_port]];
        end
        next_txn_q <= next_txn_q + 1'b1;
      end
    end
  end

  assign req_valid = xreg_valid_q;
  assign req = xreg_q;

  // tag pipeline
  typedef struct packed {
    tp_kind_e kind;
    trk_id_t trk;
    line_op_e op;
    logic [SetW-1:0] set;
    logic tag;
    logic [WayW-1:0] way;
    tag_state_e state;
    logic dirty;
    logic credit;
    logic [PortW-1:0] port;
    logic [TxnSlotW-1:0] txn;
  } tp_slot_t;

  tp_slot_t [TpLatency-1:0] tp_slot_q;
  logic [TpLatency-1:0] tp_valid_q;
  tp_slot_t tp_in;
  tp_slot_t tp_out;
  logic tp_take;

  assign tp_take = tp_req_valid && tp_ready_i;

  always_comb begin
    tp_in = '0;
    tp_in.kind = tp_req.kind;
    tp_in.trk = tp_req.trk;
    tp_in.op = tp_req.op;
    tp_in.set = tp_req.set;
    tp_in.tag = tp_req.tag[TagW-1];
    tp_in.way = tp_req.way;
    tp_in.state = tp_req.state;
    tp_in.dirty = tp_req.dirty;
    tp_in.credit = tp_req.credit;
    tp_in.port = tp_req.port;
    tp_in.txn = TxnSlotW'(tp_req.txn);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tp_valid_q <= '0;
      tp_slot_q  <= '0;
    end else begin
      tp_valid_q <= {tp_valid_q[TpLatency-2:0], tp_take};
      tp_slot_q  <= {tp_slot_q[TpLatency-2:0], tp_in};
    end
  end

  assign tp_out = tp_slot_q[TpLatency-1];
  assign tp_rsp_valid = tp_valid_q[TpLatency-1];

  // Lines differ only in their top tag bit. Each lookup is decided from the array as it stands
  // when it leaves the pipeline, and fills and updates write the array in that same cycle, so
  // results and writes take effect in pipeline order.
  tag_state_e [NumSets-1:0][NumWays-1:0] arr_state_q;
  logic [NumSets-1:0][NumWays-1:0] arr_tag_q;
  logic [NumSets-1:0][NumWays-1:0] arr_dirty_q;
  logic [NumSets-1:0][NumWays-1:0] way_busy;

  always_comb begin
    way_busy = '0;
    for (int n = 0; n < NumTrk; n++) begin
      if (busy[n].valid) way_busy[busy[n].set][busy[n].way] = 1'b1;
    end
  end

  logic [NumWays-1:0] way_hit;
  logic [NumWays-1:0] way_pending;
  logic [NumWays-1:0] way_free;
  logic [WayW-1:0] hit_way;
  logic [WayW-1:0] pending_way;
  logic [WayW-1:0] alloc_way;
  logic lookup;
  logic maint_op;

  always_comb begin
    hit_way = '0;
    pending_way = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      way_hit[w] = arr_state_q[tp_out.set][w] == TagValid && arr_tag_q[tp_out.set][w] == tp_out.tag;
      way_pending[w] = arr_state_q[tp_out.set][w] == TagPending &&
          arr_tag_q[tp_out.set][w] == tp_out.tag;
      way_free[w] = arr_state_q[tp_out.set][w] != TagPending && !way_busy[tp_out.set][w];
      if (way_hit[w]) hit_way = WayW'(w);
      if (way_pending[w]) pending_way = WayW'(w);
    end
    alloc_way = way_free[tp_way_i] ? tp_way_i : ~tp_way_i;
  end

  assign lookup   = tp_rsp_valid && tp_out.kind == TpLookup;
  assign maint_op = tp_out.op inside {OpClean, OpCleanInv, OpInv};

  logic hop_valid_q;

  // under PROGRESS no lookup allocates, hits, parks or replays
  always_comb begin
    tp_rsp = '0;
    tp_rsp.trk = tp_out.trk;
    tp_rsp.result = TpDone;
    tp_rsp.credit = tp_out.credit;
    tp_rsp.port = tp_out.port;
    if (tp_out.kind == TpLookup) begin
`ifdef PROGRESS
      tp_rsp.result = maint_op ? TpDone : TpMissNoAlloc;
`else
      if (way_hit != '0) begin
        tp_rsp.result = TpHit;
        tp_rsp.way = hit_way;
        tp_rsp.line_dirty = arr_dirty_q[tp_out.set][hit_way];
      end else if (way_pending != '0) begin
        tp_rsp.result = (tp_out.op == OpRead) ? TpMerge : TpReplay;
        tp_rsp.way = pending_way;
      end else if (maint_op) begin
        tp_rsp.result = TpDone;
      end else if (tp_alloc_i && way_free != '0) begin
        tp_rsp.result = TpMissAlloc;
        tp_rsp.way = alloc_way;
        tp_rsp.victim_valid = arr_state_q[tp_out.set][alloc_way] == TagValid;
        tp_rsp.victim_dirty = arr_dirty_q[tp_out.set][alloc_way];
        tp_rsp.victim_tag = {arr_tag_q[tp_out.set][alloc_way], (TagW - 1)'(0)};
      end else begin
        tp_rsp.result = TpMissNoAlloc;
      end
      if (tp_result_i == TpPark || tp_result_i == TpReplay) begin
        tp_rsp.result = tp_result_i;
      end
`endif
      tp_rsp.data_op = tp_rsp.result == TpHit && tp_out.op == OpRead && tp_out.credit &&
          (!hop_valid_q || hop_ready_i);
    end
  end

  // The array starts with lines chosen at will, as if the slice had run before, so hits and
  // victims occur early. The two ways of a set never start with the same line.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumSets; k++) begin
        for (int w = 0; w < NumWays; w++) begin
          arr_state_q[k][w] <= arr_valid_i[k][w] ? TagValid : TagInvalid;
          arr_tag_q[k][w]   <= arr_tag_i[k] ^ w[0];
          arr_dirty_q[k][w] <= arr_valid_i[k][w] && arr_dirty_i[k][w];
        end
      end
    end else if (tp_rsp_valid) begin
      if (tp_out.kind != TpLookup) begin
        arr_state_q[tp_out.set][tp_out.way] <= tp_out.state;
        arr_dirty_q[tp_out.set][tp_out.way] <= tp_out.dirty;
      end else if (tp_rsp.result == TpHit) begin
        if (tp_out.op inside {OpCleanInv, OpInv}) begin
          arr_state_q[tp_out.set][hit_way] <= TagInvalid;
        end
        if (tp_out.op == OpWrite) begin
          arr_dirty_q[tp_out.set][hit_way] <= 1'b1;
        end else if (maint_op) begin
          arr_dirty_q[tp_out.set][hit_way] <= 1'b0;
        end
      end else if (tp_rsp.result == TpMissAlloc) begin
        arr_state_q[tp_out.set][alloc_way] <= TagPending;
        arr_tag_q[tp_out.set][alloc_way]   <= tp_out.tag;
        arr_dirty_q[tp_out.set][alloc_way] <= 1'b0;
      end
    end
  end

  logic decide;
  trk_id_t decide_trk;
  assign decide = lookup && !(tp_rsp.result inside {TpPark, TpReplay});
  assign decide_trk = tp_rsp.trk;

  // Read hit op of the tag pipeline. It is offered in the cycle of its result, as the op
  // register of the tag pipeline is loaded at T3, and one waiting op holds back the next.
  logic hop_form;
  logic hop_take;
  trk_id_t hop_trk_q;
  logic [PortW-1:0] hop_port_q;
  logic [TxnSlotW-1:0] hop_txn_q;
  trk_id_t hop_trk;
  logic [PortW-1:0] hop_port;
  logic [TxnSlotW-1:0] hop_slot;

  assign hop_form = lookup && tp_rsp.data_op;
  assign hop_take = hop_ready_i && (hop_valid_q || hop_form);
  assign hop_trk  = hop_valid_q ? hop_trk_q : tp_out.trk;
  assign hop_port = hop_valid_q ? hop_port_q : tp_out.port;
  assign hop_slot = hop_valid_q ? hop_txn_q : tp_out.txn;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hop_valid_q <= 1'b0;
      hop_trk_q   <= '0;
      hop_port_q  <= '0;
      hop_txn_q   <= '0;
    end else begin
      hop_valid_q <= hop_valid_q ? (!hop_ready_i || hop_form) : (hop_form && !hop_ready_i);
      if (hop_form) begin
        hop_trk_q  <= tp_out.trk;
        hop_port_q <= tp_out.port;
        hop_txn_q  <= tp_out.txn;
      end
    end
  end

  // data array: one op a cycle, hit ops first, each reported DataLatency cycles after it is taken
  logic [DataLatency-1:0] data_valid_q;
  trk_id_t [DataLatency-1:0] data_trk_q;
  logic dop_take;
  logic data_answer;

  assign dop_ready = dop_ready_i && !hop_take;
  assign dop_take = dop_valid && dop_ready;
  assign data_answer = dop_take && dop.op == DoRdRsp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= '0;
      data_trk_q   <= '0;
    end else begin
      data_valid_q <= {data_valid_q[DataLatency-2:0], dop_take || hop_take};
      data_trk_q   <= {data_trk_q[DataLatency-2:0], hop_take ? hop_trk : dop.trk};
    end
  end

  always_comb begin
    devt_valid = data_valid_q[DataLatency-1];
    devt = '0;
    devt.trk = data_trk_q[DataLatency-1];
    devt.status = EccClean;
  end

  // memory reads and no-allocate writes answer within MemBound cycles
  logic [NumTrk-1:0] mem_wait_q;
  logic [NumTrk-1:0] nal_wait_q;
  logic [NumTrk-1:0][AgeW-1:0] mem_age_q;
  logic [NumTrk-1:0][AgeW-1:0] nal_age_q;
  logic [NumTrk-1:0] mem_due;
  logic [NumTrk-1:0] nal_due;

  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      mem_due[n] = mem_wait_q[n] && (mem_age_q[n] >= AgeW'(MemBound));
      nal_due[n] = nal_wait_q[n] && (nal_age_q[n] >= AgeW'(MemBound));
    end
  end

  // the lowest tracker that is due is answered first
  always_comb begin
    fevt_valid = 1'b0;
    fevt = '0;
    nevt_valid = 1'b0;
    nevt = '0;
    for (int n = NumTrk - 1; n >= 0; n--) begin
      if (mem_due[n]) begin
        fevt_valid = 1'b1;
        fevt.trk   = trk_id_t'(n);
      end
      if (nal_due[n]) begin
        nevt_valid = 1'b1;
        nevt.trk   = trk_id_t'(n);
      end
    end
    fevt.status = fevt_fail_i ? FillErr : FillOk;
    nevt.status = nevt_fail_i ? StsSlvErr : StsOk;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_wait_q <= '0;
      nal_wait_q <= '0;
      mem_age_q  <= '0;
      nal_age_q  <= '0;
    end else begin
      for (int n = 0; n < NumTrk; n++) begin
        mem_age_q[n] <= mem_wait_q[n] ? mem_age_q[n] + 1'b1 : '0;
        nal_age_q[n] <= nal_wait_q[n] ? nal_age_q[n] + 1'b1 : '0;
      end
      if (fevt_valid) mem_wait_q[fevt.trk] <= 1'b0;
      if (mreq_valid && mreq_ready_i) mem_wait_q[mreq.trk] <= 1'b1;
      if (nevt_valid) nal_wait_q[nevt.trk] <= 1'b0;
      if (nreq_valid && nreq_ready_i) nal_wait_q[nreq.trk] <= 1'b1;
    end
  end

  // response queues return a credit when a response leaves
  logic [NumPorts-1:0][CountW-1:0] rspq_q;
  logic [NumPorts-1:0][AgeW-1:0] rspq_age_q;
  logic crsp_take;
  logic lrsp_take;
  assign crsp_take = crsp_valid && crsp_ready_i;
  assign lrsp_take = lrsp_valid && lrsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rspq_q <= '0;
      rspq_age_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        rspq_q[p] <= rspq_q[p] - CountW'(rsp_free[p])
            + CountW'(crsp_take && crsp.port == PortW'(p))
            + CountW'(lrsp_take && lrsp.port == PortW'(p))
            + CountW'(data_answer && dop.port == PortW'(p))
            + CountW'(hop_take && hop_port == PortW'(p));
        rspq_age_q[p] <= (rspq_q[p] != '0 && !rsp_free[p]) ? rspq_age_q[p] + 1'b1 : '0;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      rsp_free[p] = rsp_leave_i[p] && (rspq_q[p] != '0);
    end
  end

  // Line reads come at any later cycle, once for each taken line response and in any order.
  logic [NumTrk-1:0] line_unread_q;
  assign lrsp_read = lrsp_read_i && line_unread_q[lrsp_read_trk_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_unread_q <= '0;
    end else begin
      if (lrsp_read) line_unread_q[lrsp_read_trk_i] <= 1'b0;
      if (lrsp_take) line_unread_q[lrsp.trk] <= 1'b1;
    end
  end

  // set-level step slots
  typedef enum logic [1:0] {
    SlotIdle,
    SlotOpen,
    SlotOlder,
    SlotRun
  } slot_e;

  slot_e [NumSop-1:0] slot_q;
  logic [NumSop-1:0][NumTrk-1:0] at_open_q;
  logic [NumSop-1:0] slot_set_hit;
  always_comb begin
    for (int k = 0; k < NumSop; k++) begin
      slot_set_hit[k] = (slot_q[k] != SlotIdle) && (sop_set[k] == sop_set_i);
    end
  end

`ifdef WITH_SOP
  assign sop_open_valid = sop_open_i && (slot_q[sop_slot_i] == SlotIdle) && (slot_set_hit == '0);
`else
  assign sop_open_valid = 1'b0;
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '{default: SlotIdle};
      sop_set <= '0;
    end else begin
      for (int k = 0; k < NumSop; k++) begin
        if (slot_q[k] == SlotOpen) slot_q[k] <= SlotOlder;
        if (slot_q[k] == SlotOlder && !sop_older[k]) slot_q[k] <= SlotRun;
        if (slot_q[k] == SlotRun && sop_close_i[k]) slot_q[k] <= SlotIdle;
      end
      if (sop_open_valid) begin
        slot_q[sop_slot_i]  <= SlotOpen;
        sop_set[sop_slot_i] <= sop_set_i;
      end
    end
  end

  // Accesses of each tracker seen at the ports: undecided, a tag op in the pipeline, a data op
  // before its event, a memory read or no-allocate write before its answer, or an op taken now.
  logic [NumTrk-1:0] trk_access;
  logic [NumTrk-1:0] adm_now;

  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      adm_now[n] = adm_valid && adm_trk == trk_id_t'(n);
      trk_access[n] = (live_q[n] && undecided_q[n]) || mem_wait_q[n] || nal_wait_q[n] ||
          (hop_valid_q && hop_trk_q == trk_id_t'(n)) ||
          (tp_take && tp_req.trk == trk_id_t'(n)) || (dop_take && dop.trk == trk_id_t'(n)) ||
          (hop_take && hop_trk == trk_id_t'(n)) ||
          (mreq_valid && mreq_ready_i && mreq.trk == trk_id_t'(n)) ||
          (nreq_valid && nreq_ready_i && nreq.trk == trk_id_t'(n));
      for (int i = 0; i < TpLatency; i++) begin
        if (tp_valid_q[i] && tp_slot_q[i].trk == trk_id_t'(n)) trk_access[n] = 1'b1;
      end
      for (int i = 0; i < DataLatency; i++) begin
        if (data_valid_q[i] && data_trk_q[i] == trk_id_t'(n)) trk_access[n] = 1'b1;
      end
    end
  end

  // Trackers whose last request is of the step's set are older than the step, the same-cycle
  // admission included. Each stays recorded until it is admitted again.
  logic [NumTrk-1:0] seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_open_q <= '0;
      seen_q <= '0;
    end else begin
      seen_q <= seen_q | adm_now;
      for (int k = 0; k < NumSop; k++) begin
        at_open_q[k] <= at_open_q[k] & ~adm_now;
      end
      if (sop_open_valid) begin
        for (int n = 0; n < NumTrk; n++) begin
          at_open_q[sop_slot_i][n] <= adm_now[n] ? (set_of(req.addr) == sop_set_i) :
              (seen_q[n] && set_of(line_q[n]) == sop_set_i);
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NumSop; k++) begin
      sop_active[k] = (slot_q[k] != SlotIdle);
    end
  end

  // answers: a control or line-buffer response, or a read sent from the data array, ends the
  // request of its transaction
  logic [TxnSlotW-1:0] crsp_slot;
  logic [TxnSlotW-1:0] lrsp_slot;
  logic [TxnSlotW-1:0] data_slot;
  logic crsp_final;
  logic crsp_retry;
  logic crsp_grant;
  logic [NumTrk-1:0] crsp_trk;
  logic [NumTrk-1:0] lrsp_trk;
  logic [NumTrk-1:0] data_trk;
  logic [NumTrk-1:0] hop_answer_trk;
  logic adm_reserved;
  logic refused;

  assign crsp_slot = TxnSlotW'(crsp.txn);
  assign lrsp_slot = TxnSlotW'(lrsp.txn);
  assign data_slot = TxnSlotW'(dop.txn);
  assign crsp_retry = crsp_take && crsp.kind == RspRetry;
  assign crsp_grant = crsp_take && crsp.kind == RspGrant;
  assign crsp_final = crsp_take && !(crsp.kind inside {RspRetry, RspGrant});
  assign adm_reserved = req_valid && adm_valid && req.admit == AdmitReserved;
  assign refused = req_valid && !adm_valid;

  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      crsp_trk[n] = crsp_final && live_q[n] && (txn_q[n] == crsp_slot);
      lrsp_trk[n] = lrsp_take && live_q[n] && (txn_q[n] == lrsp_slot);
      data_trk[n] = data_answer && live_q[n] && (txn_q[n] == data_slot);
      hop_answer_trk[n] = hop_take && live_q[n] && (txn_q[n] == hop_slot);
      freed[n] = crsp_trk[n] || lrsp_trk[n] || data_trk[n] || hop_answer_trk[n];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
      undecided_q <= '0;
      older_q <= '0;
      line_q <= '0;
      write_class_q <= '0;
      port_q <= '0;
      txn_q <= '0;
      age_q <= '0;
      behind_sop_q <= '0;
      wait_q <= '0;
      may_retry_q <= '0;
      refused_q <= '0;
    end else begin
      for (int n = 0; n < NumTrk; n++) begin
        age_q[n] <= live_q[n] ? age_q[n] + 1'b1 : '0;
        for (int k = 0; k < NumSop; k++) begin
          if (!sop_active[k] || sop_open_valid && sop_slot_i == SopW'(k)) begin
            behind_sop_q[n][k] <= 1'b0;
          end
        end
        if (freed[n]) begin
          live_q[n] <= 1'b0;
          for (int m = 0; m < NumTrk; m++) older_q[n][m] <= 1'b0;
        end
      end
      if (decide) undecided_q[decide_trk] <= 1'b0;

      if (req_valid) begin
        wait_q[TxnSlotW'(req.txn)] <= 1'b1;
        may_retry_q[TxnSlotW'(req.txn)] <= (req.admit == AdmitRetry);
        refused_q[TxnSlotW'(req.txn)] <= !adm_valid;
      end
      if (crsp_take && crsp.kind != RspGrant) wait_q[crsp_slot] <= 1'b0;
      if (lrsp_take) wait_q[lrsp_slot] <= 1'b0;
      if (data_answer) wait_q[data_slot] <= 1'b0;
      if (hop_take) wait_q[hop_slot] <= 1'b0;

      if (adm_valid) begin
        live_q[adm_trk] <= 1'b1;
        undecided_q[adm_trk] <= 1'b1;
        line_q[adm_trk] <= req.addr;
        write_class_q[adm_trk] <= (req.op != OpRead);
        port_q[adm_trk] <= req.port;
        txn_q[adm_trk] <= TxnSlotW'(req.txn);
        for (int m = 0; m < NumTrk; m++) begin
          older_q[m][adm_trk] <= live_q[m] && !freed[m] && (m != int'(adm_trk));
        end
        for (int k = 0; k < NumSop; k++) begin
          behind_sop_q[adm_trk][k] <= sop_active[k] && (sop_set[k] == set_of(req.addr));
        end
      end
    end
  end

  // Grants wait in the response queues in order, each with the count of responses ahead of it.
  // A grant leaves with the response that leaves when none is ahead, and the tracker is told in
  // the cycle of the credit, as dorl_rspq does. Other responses pushed in the cycle of a grant
  // are taken to be behind it.
  localparam int unsigned GrantSlots = 2;

  logic [NumPorts-1:0][GrantSlots-1:0] gq_valid_q;
  trk_id_t [NumPorts-1:0][GrantSlots-1:0] gq_trk_q;
  logic [NumPorts-1:0][GrantSlots-1:0] gq_gen_q;
  logic [NumPorts-1:0][GrantSlots-1:0][CountW-1:0] gq_ahead_q;

  // The generation is counted here from the order of the grants, as the source sees it on the
  // link, and not read from the slice's internal response.
  logic [NumPorts-1:0] grant_gen_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      grant_sent[p] = rsp_free[p] && gq_valid_q[p][0] && gq_ahead_q[p][0] == '0;
      grant_sent_trk[p] = gq_trk_q[p][0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gq_valid_q <= '0;
      gq_trk_q <= '0;
      gq_gen_q <= '0;
      gq_ahead_q <= '0;
      grant_gen_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        logic [GrantSlots-1:0] valid;
        trk_id_t [GrantSlots-1:0] trk;
        logic [GrantSlots-1:0] gen;
        logic [GrantSlots-1:0][CountW-1:0] ahead;
        valid = gq_valid_q[p];
        trk = gq_trk_q[p];
        gen = gq_gen_q[p];
        ahead = gq_ahead_q[p];
        if (grant_sent[p]) begin
          for (int g = 0; g + 1 < GrantSlots; g++) begin
            valid[g] = valid[g+1];
            trk[g] = trk[g+1];
            gen[g] = gen[g+1];
            ahead[g] = ahead[g+1];
          end
          valid[GrantSlots-1] = 1'b0;
        end
        for (int g = 0; g < GrantSlots; g++) begin
          if (rsp_free[p] && valid[g] && ahead[g] != '0) ahead[g] = ahead[g] - 1'b1;
        end
        if (crsp_grant && crsp.port == PortW'(p)) begin
          for (int g = GrantSlots - 1; g >= 0; g--) begin
            if (!valid[g] && (g == 0 || valid[g-1])) begin
              valid[g] = 1'b1;
              trk[g] = trk_id_t'(crsp.txn);
              gen[g] = grant_gen_q[p];
              ahead[g] = rspq_q[p] - CountW'(rsp_free[p]);
            end
          end
          grant_gen_q[p] <= !grant_gen_q[p];
        end
        gq_valid_q[p] <= valid;
        gq_trk_q[p] <= trk;
        gq_gen_q[p] <= gen;
        gq_ahead_q[p] <= ahead;
      end
    end
  end

  // A grant leaves for a reserved row of its own port whose grant has not yet left, and the
  // grants of one source and generation leave in the order of their ranks.
  logic [NumPorts-1:0] sent_row_ok;
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      trk_id_t row;
      row = grant_sent_trk[p];
      sent_row_ok[p] = u_dut.u_retry.u_rsv.rsv_q[row] && !u_dut.u_retry.u_rsv.rsv_sent_q[row] &&
          u_dut.u_retry.u_rsv.rsv_src_q[row][PortW+SrcW-1-:PortW] == PortW'(p);
      for (int n = 0; n < NumTrk; n++) begin
        if (u_dut.u_retry.u_rsv.rsv_q[n] && !u_dut.u_retry.u_rsv.rsv_sent_q[n] &&
            !(u_dut.u_retry.u_rsv.grant_q && u_dut.u_retry.u_rsv.grant_trk_q == trk_id_t'(n)) &&
            u_dut.u_retry.u_rsv.rsv_src_q[n] == u_dut.u_retry.u_rsv.rsv_src_q[row] &&
            u_dut.u_retry.u_rsv.rsv_gen_q[n] == u_dut.u_retry.u_rsv.rsv_gen_q[row] &&
            u_dut.u_retry.u_rsv.rsv_rank_q[n] < u_dut.u_retry.u_rsv.rsv_rank_q[row]) begin
          sent_row_ok[p] = 1'b0;
        end
      end
    end
  end

  // reservations and pending grants of each port
  // a grant still in a response queue holds its tracker toward the limits as well
  logic [CountW-1:0] held_total;
  always_comb begin
    rsv_total = '0;
    held_total = '0;
    for (int p = 0; p < NumPorts; p++) begin
      rsv_total = rsv_total + rsv_q[p];
      for (int g = 0; g < GrantSlots; g++) held_total = held_total + CountW'(gq_valid_q[p][g]);
    end
    held_total = held_total + rsv_total;
  end

  logic [NumPorts-1:0] port_room;
  logic [CountW-1:0] live_total;
  logic [NumPorts-1:0][CountW-1:0] port_live;
  always_comb begin
    live_total = '0;
    port_live  = '0;
    for (int n = 0; n < NumTrk; n++) begin
      live_total = live_total + CountW'(live_q[n]);
      port_live[port_q[n]] = port_live[port_q[n]] + CountW'(live_q[n]);
    end
    for (int p = 0; p < NumPorts; p++) begin
      port_room[p] = (port_live[p] == '0) && (held_total == '0)
          && (live_total + CountW'(2) <= CountW'(NumTrk));
    end
  end

  // expiry is not told per source, so it is taken from the first port that holds one
  logic [NumPorts-1:0] rsv_used;
  logic [NumPorts-1:0] rsv_expired;
  always_comb begin
    logic found;
    found = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      rsv_used[p] = adm_reserved && req.port == PortW'(p);
      rsv_expired[p] = rsv_timeout && !found && rsv_q[p] > CountW'(rsv_used[p]);
      found = found || rsv_expired[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      rsv_q <= '0;
      held_gen_q <= '0;
      grant_wait_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        logic [HeldSlots-1:0] gens;
        logic [CountW-1:0] kept;
        gens = held_gen_q[p];
        if (rsv_used[p]) gens = gens >> 1;
        if (rsv_expired[p]) gens = gens >> 1;
        kept = rsv_q[p] - CountW'(rsv_used[p]) - CountW'(rsv_expired[p]);
        if (grant_sent[p] && kept < CountW'(HeldSlots)) gens[kept] = gq_gen_q[p][0];
        held_gen_q[p] <= gens;
        rsv_q[p] <= kept + CountW'(grant_sent[p]);
        pending_q[p] <= pending_q[p] + CountW'(crsp_retry && crsp.port == PortW'(p))
            - CountW'(crsp_grant && crsp.port == PortW'(p));
        grant_wait_q[p] <= (pending_q[p] != '0 && port_room[p]) ? grant_wait_q[p] + 1'b1 : '0;
      end
    end
  end

  // environment assumptions
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (rspq_age_q[p] >= AgeW'(RspBound)) assume (rsp_leave_i[p]);
      end
      if (OneSet) assume (sop_set_i == '0);
      if (FastEnv) assume (tp_ready_i && mreq_ready_i && nreq_ready_i);
`ifdef PROGRESS
      assume (tp_ready_i);
      assume (crsp_ready_i);
      assume (lrsp_ready_i);
      assume (line_unread_q == '0 || lrsp_read);
      assume (mreq_ready_i);
      assume (nreq_ready_i);
      assume (dop_ready_i);
      assume (hop_ready_i);
`endif
    end
  end

`ifdef COVER_EVENTS
  // the events that the properties above speak of all occur within the proof depth
  logic [NumTrk-1:0] older_write_decided;
  logic [NumTrk-1:0] older_set_live;
  always_comb begin
    for (int m = 0; m < NumTrk; m++) begin
      older_write_decided[m] = older_q[m][decide_trk] && live_q[m] && !undecided_q[m] &&
          write_class_q[m] && line_q[m] == line_q[decide_trk];
      older_set_live[m] = live_q[m] && set_of(line_q[m]) == sop_set_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (decide && write_class_q[decide_trk] && older_write_decided != '0);
      cover (decide && !write_class_q[decide_trk] && older_write_decided != '0);
      cover (sop_open_valid && older_set_live != '0);
      cover (adm_valid && sop_active != '0 && behind_sop_q == '0 && sop_set[0] == set_of(
          req.addr
      ) && sop_active[0]);
      cover (crsp_retry);
      cover (crsp_grant);
      cover (decide && tp_rsp.result == TpHit);
      cover (decide && tp_rsp.result == TpMerge);
      cover (dop_take && dop.op == DoRdVictim);
      cover (data_answer);
      cover (hop_take);
      cover (hop_take && hop_valid_q);
    end
  end
`endif

`ifdef COVER_FILL
  always_comb begin
    if (rst_ni) begin
      cover (lrsp_take);
      cover (tp_rsp_valid && tp_out.kind == TpFill && tp_out.state == TagValid);
    end
  end
`endif

`ifdef ROUND_ENV
  // Every ready stays high, every response leaves at once, every lookup that misses allocates
  // and only resends are sent after the first few cycles. This keeps the fastest rounds and
  // leaves the search few choices. Two rounds need a third request, which the crossbar can
  // take only from cycle 4.
`ifdef TWO_ROUNDS
  localparam int unsigned RoundSends = 5;
`else
  localparam int unsigned RoundSends = 3;
`endif
  always_comb begin
    if (rst_ni) begin
      assume (tp_ready_i && dop_ready_i && hop_ready_i && mreq_ready_i && nreq_ready_i);
      assume (crsp_ready_i && lrsp_ready_i);
      assume (line_unread_q == '0 || lrsp_read);
      assume (rsp_leave_i == '1);
      assume (!(tp_result_i inside {TpPark, TpReplay}));
      assume (tp_alloc_i);
      assume (!fevt_fail_i);
      for (int p = 0; p < NumPorts; p++) begin
        if (cycle_q >= AgeW'(RoundSends)) assume (!want_i[p] || admit_i[p] == AdmitReserved);
      end
    end
  end
`endif

`ifdef COVER_ROUND
  // the steps of a round of retry, grant, resend, fill and answer
  logic [NumTrk-1:0] resend_q;
  logic [NumTrk-1:0] alloc_q;
  logic [NumTrk-1:0] filled_q;
  logic retry_seen_q;
  logic round_end;
  logic round_done_q;

  assign round_end = (freed & resend_q & filled_q) != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resend_q <= '0;
      alloc_q <= '0;
      filled_q <= '0;
      retry_seen_q <= 1'b0;
      round_done_q <= 1'b0;
    end else begin
      if (decide && tp_rsp.result == TpMissAlloc) alloc_q[decide_trk] <= 1'b1;
      if (fevt_valid && fevt.status == FillOk && alloc_q[fevt.trk]) filled_q[fevt.trk] <= 1'b1;
      if (adm_valid) begin
        resend_q[adm_trk] <= adm_reserved && retry_seen_q;
        alloc_q[adm_trk]  <= 1'b0;
        filled_q[adm_trk] <= 1'b0;
      end
      if (crsp_retry) retry_seen_q <= 1'b1;
      if (round_end) round_done_q <= 1'b1;
    end
  end

  // reads from port 0 only
  always_comb begin
    if (rst_ni) begin
      for (int p = 0; p < NumPorts; p++) begin
        if (p != 0) assume (!want_i[p]);
        assume (op_i[p] == OpRead && !poison_i[p]);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
`ifdef TWO_ROUNDS
      cover (round_end && round_done_q);
`else
      cover (crsp_grant && retry_seen_q);
      cover (adm_reserved && retry_seen_q);
      cover (round_end);
`endif
    end
  end
`endif

`ifdef CHECK_COUNT
  // The registered counts and the fields they count are internal to dorl_trk, so they are
  // reached by name, all in this one place.
  localparam int unsigned CntW = TrkW + 1;
  localparam int unsigned SrcIdxW = PortW + SrcW;
  localparam int unsigned KeyW = SrcIdxW + 1;
  localparam int unsigned NumKeys = 2 * NumSrc;
  logic [NumTrk-1:0] trk_active;
  logic [NumTrk-1:0][PortW-1:0] trk_port;
  logic [NumTrk-1:0] trk_reserved;
  logic [NumTrk-1:0][SrcIdxW-1:0] trk_rsv_src;
  logic [NumTrk-1:0][KeyW-1:0] trk_rsv_key;
  logic [NumTrk-1:0] trk_sent;
  logic [NumTrk-1:0][CntW-1:0] trk_rsv_rank;
  logic [NumKeys-1:0][CntW-1:0] key_rsv_count;
  logic [NumKeys-1:0][CntW-1:0] key_sent_count;
  logic [CntW-1:0] free_count;
  logic [NumPorts-1:0][CntW-1:0] port_count;
  logic [CntW-1:0] free_release;
  logic [NumPorts-1:0][CntW-1:0] port_release;
  logic [3:0] free_ge;
  logic [NumPorts-1:0][3:0] port_lt;

  assign trk_active = u_dut.active;
  assign trk_port   = u_dut.port;
  logic [NumTrk-1:0] trk_late;

  // a grant is written into the reservation table a cycle after it is counted
  always_comb begin
    trk_late = '0;
    trk_reserved = u_dut.u_retry.u_rsv.rsv_q;
    trk_rsv_src = u_dut.u_retry.u_rsv.rsv_src_q;
    trk_sent = u_dut.u_retry.u_rsv.rsv_sent_q & u_dut.u_retry.u_rsv.rsv_q;
    for (int n = 0; n < NumTrk; n++) begin
      trk_rsv_key[n] = {u_dut.u_retry.u_rsv.rsv_src_q[n], u_dut.u_retry.u_rsv.rsv_gen_q[n]};
    end
    if (u_dut.u_retry.u_rsv.grant_q) begin
      trk_late[u_dut.u_retry.u_rsv.grant_trk_q] = 1'b1;
      trk_reserved[u_dut.u_retry.u_rsv.grant_trk_q] = 1'b1;
      trk_rsv_src[u_dut.u_retry.u_rsv.grant_trk_q] = u_dut.u_retry.u_rsv.grant_src_q;
      trk_rsv_key[u_dut.u_retry.u_rsv.grant_trk_q] = {
        u_dut.u_retry.u_rsv.grant_src_q, u_dut.u_retry.u_rsv.grant_gen_q
      };
      trk_sent[u_dut.u_retry.u_rsv.grant_trk_q] = 1'b0;
    end
  end

  assign trk_rsv_rank = u_dut.u_retry.u_rsv.rsv_rank_q;
  assign key_rsv_count = u_dut.u_retry.u_rsv.rsv_count_q;
  assign key_sent_count = u_dut.u_retry.u_rsv.rsv_sent_count_q;
  assign free_count = u_dut.u_retry.free_count;
  assign port_count = u_dut.u_retry.port_count;
  assign free_release = u_dut.u_retry.release_q;
  assign port_release = u_dut.u_retry.port_release_q;
  assign free_ge = u_dut.u_retry.free_ge_q;
  assign port_lt = u_dut.u_retry.port_lt_q;

  logic [CntW-1:0] free_pop;
  logic [NumPorts-1:0][CntW-1:0] port_pop;
  logic [NumKeys-1:0][CntW-1:0] key_pop;
  logic [NumKeys-1:0][CntW-1:0] key_sent_pop;
  logic rank_wrong;
  logic flags_wrong;

  // ranks count the older reservations of one source and generation, whose grants leave first
  always_comb begin
    free_pop = '0;
    port_pop = '0;
    key_pop = '0;
    key_sent_pop = '0;
    rank_wrong = 1'b0;
    for (int n = 0; n < NumTrk; n++) begin
      free_pop = free_pop + CntW'(!trk_active[n] && !trk_reserved[n]);
      for (int p = 0; p < NumPorts; p++) begin
        port_pop[p] = port_pop[p] + CntW'(trk_active[n] && trk_port[n] == PortW'(p)) +
            CntW'(trk_reserved[n] && trk_rsv_src[n][SrcIdxW-1-:PortW] == PortW'(p));
      end
      for (int k = 0; k < NumKeys; k++) begin
        key_pop[k] = key_pop[k] + CntW'(trk_reserved[n] && !trk_late[n] && trk_rsv_key[n] == KeyW'(k));
        key_sent_pop[k] = key_sent_pop[k] + CntW'(trk_sent[n] && trk_rsv_key[n] == KeyW'(k));
      end
      if (trk_reserved[n] && !trk_late[n] && trk_rsv_rank[n] >= key_rsv_count[trk_rsv_key[n]]) begin
        rank_wrong = 1'b1;
      end
      for (int m = 0; m < NumTrk; m++) begin
        if (m != n && trk_reserved[n] && trk_reserved[m] && !trk_late[n] && !trk_late[m] &&
            trk_rsv_key[n] == trk_rsv_key[m] &&
            (trk_rsv_rank[n] == trk_rsv_rank[m] ||
             !trk_sent[n] && trk_sent[m] && trk_rsv_rank[n] < trk_rsv_rank[m])) begin
          rank_wrong = 1'b1;
        end
      end
    end
  end

  // admission state of the retry unit against the state it is formed from
  logic adm_state_wrong;

  always_comb begin
    adm_state_wrong = 1'b0;
    if (u_dut.u_retry.free_q != ~trk_active) adm_state_wrong = 1'b1;
    if ((u_dut.u_retry.next_q & (u_dut.u_retry.next_q - 1'b1)) != '0) adm_state_wrong = 1'b1;
    if (u_dut.u_retry.next_any_q != (|u_dut.u_retry.next_q)) adm_state_wrong = 1'b1;
    if (u_dut.u_retry.next_any_q && !u_dut.u_retry.next_q[u_dut.u_retry.next_idx_q]) adm_state_wrong = 1'b1;
    if ((u_dut.u_retry.next_q & (trk_active | trk_reserved)) != '0) adm_state_wrong = 1'b1;
    if (u_dut.u_retry.next_any_q != free_ge[0]) adm_state_wrong = 1'b1;
    if (u_dut.u_retry.u_grant.pend_any_q && !(|u_dut.u_retry.u_grant.pend_nz)) adm_state_wrong = 1'b1;
    if (u_dut.u_retry.u_rsv.due_onehot_q != NumTrk'(1) << u_dut.u_retry.u_rsv.due_trk_q) begin
      adm_state_wrong = 1'b1;
    end
    for (int n = 0; n < NumTrk; n++) begin
      if (u_dut.u_retry.u_rsv.rsv_oldest_q[n] != (trk_sent[n] && trk_rsv_rank[n] == '0)) begin
        adm_state_wrong = 1'b1;
      end
    end
    for (int k = 0; k < NumKeys; k++) begin
      if (u_dut.u_retry.u_rsv.has_rsv_q[k] != (key_sent_count[k] != '0)) adm_state_wrong = 1'b1;
    end
    for (int n = 0; n < NumTrk; n++) begin
      if (u_dut.u_retry.u_rsv.rsv_q[n] && u_dut.u_retry.u_rsv.rsv_armed_q[n] &&
          !u_dut.u_retry.u_rsv.rsv_sent_q[n]) begin
        adm_state_wrong = 1'b1;
      end
    end
  end

  // the port flags take the limit a cycle after reset
  always_comb begin
    flags_wrong = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (free_ge[k] != (free_count - free_release >= CntW'(k + 1))) flags_wrong = 1'b1;
      for (int p = 0; p < NumPorts; p++) begin
        if (cycle_q != '0 && port_lt[p][k] != ((CntW + 1)'(port_count[p] + port_release[p]) +
                                               (CntW + 1)'(k) < (CntW + 1)'(TrkLimit))) begin
          flags_wrong = 1'b1;
        end
      end
    end
  end
`endif

`ifdef CHECK_ISSUE_KEPT
  // issue permission of the trackers, reached by name
  logic [NumTrk-1:0] issue_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_open_q <= '0;
    end else begin
      issue_open_q <= u_dut.tp_wait & u_dut.issue_ok;
    end
  end
`endif

  // properties
  always_comb begin
    if (rst_ni) begin
`ifdef CHECK_ORDER_LINE_WRITE
      if (decide && write_class_q[decide_trk]) begin
        for (int m = 0; m < NumTrk; m++) begin
          assert (!(older_q[m][decide_trk] && undecided_q[m] && write_class_q[m] &&
                    line_q[m] == line_q[decide_trk]));
        end
      end
`endif
`ifdef CHECK_ORDER_LINE_READ
      if (decide && !write_class_q[decide_trk]) begin
        for (int m = 0; m < NumTrk; m++) begin
          assert (!(older_q[m][decide_trk] && undecided_q[m] && write_class_q[m] &&
                    line_q[m] == line_q[decide_trk]));
        end
      end
`endif
`ifdef CHECK_ORDER_SET
      if (decide) begin
        for (int m = 0; m < NumTrk; m++) begin
          assert (!(older_q[m][decide_trk] && undecided_q[m] &&
                    set_of(line_q[m]) == set_of(line_q[decide_trk])));
        end
        assert (behind_sop_q[decide_trk] == '0);
      end
`endif
`ifdef CHECK_SOP_OLDER
      // a started step meets no tag, data or memory access of a tracker older than it
      for (int k = 0; k < NumSop; k++) begin
        if ((slot_q[k] == SlotOlder && !sop_older[k]) || slot_q[k] == SlotRun) begin
          assert ((at_open_q[k] & trk_access & ~adm_now) == '0);
        end
      end
`endif
`ifdef CHECK_ONE_RESPONSE
      if (crsp_take && crsp.kind != RspGrant) assert (wait_q[crsp_slot]);
      if (crsp_retry) assert (may_retry_q[crsp_slot]);
      if (lrsp_take) assert (wait_q[lrsp_slot]);
      if (lrsp_take) assert (live_q[lrsp.trk] && txn_q[lrsp.trk] == lrsp_slot);
      if (lrsp_take) assert (!line_unread_q[lrsp.trk]);
      if (data_answer) assert (wait_q[data_slot]);
      if (data_answer) assert (live_q[dop.trk] && txn_q[dop.trk] == data_slot);
      if (hop_take) assert (wait_q[hop_slot]);
      if (hop_take) assert (live_q[hop_trk] && txn_q[hop_trk] == hop_slot);
      if (crsp_final && !(refused_q[crsp_slot])) assert (crsp_trk != '0);
      if (decide) assert (live_q[decide_trk] && undecided_q[decide_trk]);
`endif
`ifdef CHECK_ISSUE_KEPT
      // a waiting lookup once allowed stays allowed, so the tag request pick never holds one back
      assert ((issue_open_q & u_dut.tp_wait & ~u_dut.issue_ok) == '0);
`endif
`ifdef CHECK_ALLOC_ONCE
      if (adm_valid) assert (!live_q[adm_trk] || freed[adm_trk]);
`endif
`ifdef CHECK_PORT_COUNT
      if (adm_valid && req.admit != AdmitReserved) begin
        assert (port_live[req.port] < CountW'(TrkLimit));
        // a reservation whose expiry pulse shows in this cycle is free already
        assert (live_total + held_total < CountW'(NumTrk) + CountW'(rsv_timeout));
      end
`endif
`ifdef CHECK_RSV_ONCE
      assert (32'(adm_reserved) + 32'(rsv_timeout) <= 32'(rsv_total));
`endif
      // The grant queue of the harness is checked for room in the bounded runs, and a grant that
      // leaves it for an unsent reservation of its port in the reservation tasks. The induction of
      // the count invariants assumes both, because it starts from states no bounded run reaches.
      for (int p = 0; p < NumPorts; p++) begin
`ifdef CHECK_COUNT
        if (crsp_grant && crsp.port == PortW'(p) && !grant_sent[p]) assume (!gq_valid_q[p][GrantSlots-1]);
        if (grant_sent[p]) assume (sent_row_ok[p]);
`else
        if (crsp_grant && crsp.port == PortW'(p) && !grant_sent[p]) assert (!gq_valid_q[p][GrantSlots-1]);
`endif
`ifdef CHECK_RSV_ONCE
        if (grant_sent[p]) assert (sent_row_ok[p]);
`endif
      end
`ifdef CHECK_COUNT
      assert (free_count == free_pop);
      assert (port_count == port_pop);
      assert ((trk_reserved & trk_active) == '0);
      assert (key_rsv_count == key_pop);
      assert (key_sent_count == key_sent_pop);
      assert (!rank_wrong);
      assert (!flags_wrong);
      assert (!adm_state_wrong);
      assert (u_dut.u_retry.u_rsv.rsv_src_n_q == ~u_dut.u_retry.u_rsv.rsv_src_q);
      assert (u_dut.u_retry.u_rsv.rsv_gen_n_q == ~u_dut.u_retry.u_rsv.rsv_gen_q);
      assert (!(u_dut.u_retry.grant_go && req_valid && adm_valid && req.admit == AdmitRetry));
`endif
`ifdef CHECK_ANSWER_BOUND
      for (int n = 0; n < NumTrk; n++) assert (!live_q[n] || age_q[n] < AgeW'(AnswerBound));
`endif
`ifdef CHECK_GRANT_BOUND
      for (int p = 0; p < NumPorts; p++) assert (grant_wait_q[p] < AgeW'(GrantBound));
`endif
    end
  end

endmodule
