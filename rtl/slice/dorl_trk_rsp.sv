`include "dorl_assert.svh"

module dorl_trk_rsp
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,

    input logic adm_wr_valid_i,
    input trk_id_t adm_wr_trk_i,
    input line_req_t req_i,
    input logic tp_rsp_valid_i,
    input tp_rsp_t tp_rsp_i,

    output logic crsp_valid_o,
    output line_rsp_t crsp_o,
    input logic crsp_ready_i,
    output logic lrsp_req_valid_o,
    output lbuf_rsp_req_t lrsp_req_o,
    input logic lrsp_req_ready_i,
    input logic lrsp_read_i,
    input trk_id_t lrsp_read_trk_i,
    input logic [NumPorts-1:0] rsp_free_i,

    output logic mrel_valid_o,
    output line_addr_t mrel_o,
    output logic notice_valid_o,
    output notice_t notice_o,
    output logic stash_drop_o,

    input logic [NumPorts-1:0] ctrl_valid_i,
    input line_rsp_t [NumPorts-1:0] ctrl_i,
    output logic [NumPorts-1:0] ctrl_pop_o,

    input logic [NumPorts-1:0][NumTrk-1:0] cred_want_i,
    input logic [NumTrk-1:0] crsp_want_i,
    input logic [NumTrk-1:0] lrsp_want_i,
    input rsp_kind_e [NumTrk-1:0] rsp_kind_i,
    input rsp_status_e [NumTrk-1:0] rsp_status_i,
    input logic [NumTrk-1:0] rsp_poison_i,
    input logic [NumTrk-1:0] mrel_want_i,
    input logic [NumTrk-1:0] notice_want_i,
    input logic [NumTrk-1:0] drop_want_i,
    input logic [NumTrk-1:0][PortW-1:0] port_i,
    output logic [NumPorts-1:0][1:0] look_credit_o,
    input logic [NumPorts-1:0] look_take_i,

    output logic [NumTrk-1:0] cred_give_o,
    output logic [NumTrk-1:0] crsp_take_o,
    output logic [NumTrk-1:0] lrsp_take_o,
    output logic [NumTrk-1:0] rsp_acc_o,
    output logic [NumTrk-1:0] evt_take_o,
    output logic evt_take_mrel_o,
    output logic evt_take_notice_o,
    output logic evt_take_drop_o
);

  localparam int unsigned CredW = $clog2(RspqDepth + 1);
  localparam int unsigned CrspN = NumTrk + NumPorts;
  localparam int unsigned CrspIdxW = $clog2(CrspN);

  localparam int unsigned LookCredits = 2;

  trk_pay_t adm_pay;
  logic trk_rsp_valid;
  trk_pay_t pay_q;

  assign adm_pay = '{
          addr: req_i.addr,
          part: req_i.part,
          src: req_i.src,
          txn: req_i.txn,
          stash_tgt: req_i.stash_tgt
      };

  // The payload RAMs are written a cycle after the admission from a capture register, at the
  // registered admission of the retry unit, because no tracker answers or sends an event that
  // soon.
  always_ff @(posedge clk_i) begin
    pay_q <= adm_pay;
  end
  assign trk_rsp_valid = tp_rsp_valid_i && (32'(tp_rsp_i.trk) < NumTrk);

  // response credits, one counter per port
  logic [NumPorts-1:0][CredW-1:0] credit_q;
  logic [NumPorts-1:0] head_credit_q;
  logic [NumTrk-1:0] cred_give_q;
  logic [NumTrk-1:0] cred_give_d;
  logic [NumPorts-1:0][1:0] look_q;
  logic [NumPorts-1:0] look_fill;
  logic [NumPorts-1:0] look_back;
  logic [NumPorts-1:0] cred_left;
  logic [NumPorts-1:0] cred_go;
  logic [NumPorts-1:0] head_give;
  logic [NumPorts-1:0][NumTrk:0] cred_cand;
  logic [NumPorts-1:0][NumTrk:0] cred_gnt;
  logic [NumPorts-1:0] cred_any;
  logic [NumPorts-1:0] ctrl_pop;

  for (genvar p = 0; p < NumPorts; p++) begin : g_credit
    logic [$clog2(NumTrk+1)-1:0] unused_idx;

    // a tracker whose grant is still in the register is not offered again
    assign cred_cand[p] = {ctrl_valid_i[p] && !head_credit_q[p], cred_want_i[p] & ~cred_give_q};

    dorl_rr_arb #(
        .N(NumTrk + 1)
    ) u_cred_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(cred_cand[p]),
        .advance_i(cred_left[p]),
        .gnt_o(cred_gnt[p]),
        .idx_o(unused_idx),
        .valid_o(cred_any[p])
    );

    // Credits set aside for read lookups are refilled ahead of the trackers. A lookup whose
    // result forms no data op hands its credit back here.
    assign look_fill[p] = (look_q[p] - 2'(look_take_i[p]) < 2'(LookCredits)) &&
        (credit_q[p] != '0);
    assign look_back[p] = trk_rsp_valid && tp_rsp_i.credit && !tp_rsp_i.data_op &&
        (tp_rsp_i.port == PortW'(p));

    // The arbiter gates its pointer with its own valid, so it advances on the counter test alone
    // and the OR over its candidates stays off the enable of its mask register.
    assign cred_left[p] = credit_q[p] > CredW'(look_fill[p]);
    assign cred_go[p] = cred_any[p] && cred_left[p];
    assign head_give[p] = cred_go[p] && cred_gnt[p][NumTrk];
    assign look_credit_o[p] = look_q[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[p] <= CredW'(RspqDepth);
        look_q[p] <= '0;
        head_credit_q[p] <= 1'b0;
      end else begin
        look_q[p] <= look_q[p] - 2'(look_take_i[p]) + 2'(look_fill[p]);
        credit_q[p] <= credit_q[p] + CredW'(rsp_free_i[p]) + CredW'(look_back[p]) -
                       CredW'(look_fill[p]) - CredW'(cred_go[p]);
        if (head_give[p]) begin
          head_credit_q[p] <= 1'b1;
        end else if (ctrl_pop[p]) begin
          head_credit_q[p] <= 1'b0;
        end
      end
    end

    `DORL_ASSERT(credit_in_range, credit_q[p] <= CredW'(RspqDepth))
    `DORL_ASSERT(credit_no_underflow, credit_q[p] >= CredW'(look_fill[p]) + CredW'(cred_go[p]))
    `DORL_ASSERT(credit_no_overflow,
                 credit_q[p] + CredW'(rsp_free_i[p]) + CredW'(look_back[p]) <= CredW'(RspqDepth))
    `DORL_ASSERT(look_in_range, look_q[p] <= 2'(LookCredits))
    `DORL_ASSERT(look_take_has_credit, look_take_i[p] |-> look_q[p] != '0)
  end

  // the counter is decremented at the choice and the tracker gets its credit a cycle later
  always_comb begin
    cred_give_d = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (cred_left[p]) begin
        cred_give_d = cred_give_d | cred_gnt[p][NumTrk-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cred_give_q <= '0;
    end else begin
      cred_give_q <= cred_give_d;
    end
  end

  assign cred_give_o = cred_give_q;

  // control responses: queued refusals and grants per port, and tracker responses
  line_rsp_t crsp_q;
  logic crsp_from_trk_q;
  trk_id_t crsp_trk_q;
  logic crsp_move;
  logic [CrspN-1:0] crsp_want;
  logic [CrspN-1:0] crsp_gnt;
  logic [CrspIdxW-1:0] crsp_idx;
  logic [CrspN-1:0] crsp_take;
  logic [CrspN-1:0] crsp_moved;
  logic crsp_pick_valid;
  logic crsp_pick_full;
  logic crsp_load_unused;
  logic [CrspIdxW-1:0] crsp_next_idx_unused;
  logic crsp_from_trk;
  trk_id_t crsp_trk;
  line_rsp_t crsp_next;
  line_rsp_t crsp_ctrl;
  trk_pay_t crsp_pay;

  assign crsp_want = {ctrl_valid_i & head_credit_q, crsp_want_i};

  dorl_trk_pick #(
      .N(CrspN)
  ) u_crsp_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .want_i(crsp_want),
      .cand_i(crsp_want),
      .ready_i(crsp_ready_i),
      .valid_o(crsp_pick_valid),
      .move_o(crsp_move),
      .out_valid_o(crsp_valid_o),
      .gnt_o(crsp_gnt),
      .idx_o(crsp_idx),
      .take_o(crsp_take),
      .moved_o(crsp_moved),
      .full_o(crsp_pick_full),
      .load_o(crsp_load_unused),
      .next_idx_o(crsp_next_idx_unused)
  );

  assign crsp_take_o = crsp_take[NumTrk-1:0];
  assign ctrl_pop = crsp_take[CrspN-1:NumTrk];
  assign ctrl_pop_o = ctrl_pop;
  assign crsp_from_trk = !(|crsp_gnt[CrspN-1:NumTrk]);
  assign crsp_trk = trk_id_t'(crsp_idx);

  // fields of the picked tracker or queue head, gathered with the one-hot grant
  always_comb begin
    crsp_ctrl = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (crsp_gnt[NumTrk+p]) begin
        crsp_ctrl = crsp_ctrl | ctrl_i[p];
      end
    end
  end

  always_comb begin
    if (!crsp_from_trk) begin
      crsp_next = crsp_ctrl;
    end else begin
      crsp_next = '0;
      for (int n = 0; n < NumTrk; n++) begin
        if (crsp_gnt[n]) begin
          crsp_next.kind = rsp_kind_e'(crsp_next.kind | rsp_kind_i[n]);
          crsp_next.status = rsp_status_e'(crsp_next.status | rsp_status_i[n]);
          crsp_next.poison = crsp_next.poison | rsp_poison_i[n];
          crsp_next.port = crsp_next.port | port_i[n];
        end
      end
      crsp_next.slice = slice_id_i;
    end
  end

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_crsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_wr_valid_i),
      .waddr_i(adm_wr_trk_i),
      .wdata_i(pay_q),
      .re_i(crsp_move && crsp_from_trk),
      .raddr_i(crsp_trk),
      .rdata_o(crsp_pay)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crsp_from_trk_q <= 1'b0;
      crsp_trk_q <= '0;
    end else if (crsp_move) begin
      crsp_from_trk_q <= crsp_from_trk;
      crsp_trk_q <= crsp_trk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (crsp_move) begin
      crsp_q <= crsp_next;
    end
  end

  always_comb begin
    crsp_o = crsp_q;
    if (crsp_from_trk_q) begin
      crsp_o.src = crsp_pay.src;
      crsp_o.txn = crsp_pay.txn;
    end
  end

  // responses from the line buffer
  lbuf_rsp_req_t lrsp_q;
  logic lrsp_move;
  logic lrsp_pick_valid;
  logic [NumTrk-1:0] lrsp_gnt;
  trk_id_t lrsp_idx;
  logic lrsp_pick_full;
  logic lrsp_load_unused;
  trk_id_t lrsp_next_idx_unused;
  logic [NumTrk-1:0] lrsp_moved_unused;
  trk_pay_t lrsp_pay;

  dorl_trk_pick #(
      .N(NumTrk)
  ) u_lrsp_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .want_i(lrsp_want_i),
      .cand_i(lrsp_want_i),
      .ready_i(lrsp_req_ready_i),
      .valid_o(lrsp_pick_valid),
      .move_o(lrsp_move),
      .out_valid_o(lrsp_req_valid_o),
      .gnt_o(lrsp_gnt),
      .idx_o(lrsp_idx),
      .take_o(lrsp_take_o),
      .moved_o(lrsp_moved_unused),
      .full_o(lrsp_pick_full),
      .load_o(lrsp_load_unused),
      .next_idx_o(lrsp_next_idx_unused)
  );

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_lrsp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_wr_valid_i),
      .waddr_i(adm_wr_trk_i),
      .wdata_i(pay_q),
      .re_i(lrsp_move),
      .raddr_i(lrsp_idx),
      .rdata_o(lrsp_pay)
  );

  logic [PortW-1:0] lrsp_pick_port;

  always_comb begin
    lrsp_pick_port = '0;
    for (int n = 0; n < NumTrk; n++) begin
      if (lrsp_gnt[n]) begin
        lrsp_pick_port = lrsp_pick_port | port_i[n];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lrsp_move) begin
      lrsp_q <= '{
          trk: lrsp_idx,
          port: lrsp_pick_port,
          src: '0,
          txn: '0,
          poison: |(lrsp_gnt & rsp_poison_i)
      };
    end
  end

  always_comb begin
    lrsp_req_o = lrsp_q;
    lrsp_req_o.src = lrsp_pay.src;
    lrsp_req_o.txn = lrsp_pay.txn;
  end

  // A tracker with a line response stays allocated until the line buffer has read the line,
  // because the next admission to the tracker rewrites it.
  logic [NumTrk-1:0] rsp_acc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_acc_q <= '0;
    end else begin
      rsp_acc_q <= '0;
      if (crsp_valid_o && crsp_ready_i && crsp_from_trk_q) begin
        rsp_acc_q[crsp_trk_q] <= 1'b1;
      end
      if (lrsp_read_i) begin
        rsp_acc_q[lrsp_read_trk_i] <= 1'b1;
      end
    end
  end

  assign rsp_acc_o = rsp_acc_q;

  // marker releases, stash notices and drops, one tracker per cycle
  logic [NumTrk-1:0] evt_want;
  logic [NumTrk-1:0] evt_gnt;
  trk_id_t evt_idx;
  logic evt_pick_valid;
  logic evt_pick_full;
  logic evt_move_unused;
  logic evt_out_unused;
  logic evt_load_unused;
  trk_id_t evt_next_idx_unused;
  logic [NumTrk-1:0] evt_moved_unused;
  logic mrel_valid_q;
  logic notice_valid_q;
  logic drop_q;
  trk_pay_t evt_pay;

  assign evt_want = mrel_want_i | notice_want_i | drop_want_i;

  dorl_trk_pick #(
      .N(NumTrk),
      .OutValid(1'b0)
  ) u_evt_pick (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .want_i(evt_want),
      .cand_i(evt_want),
      .ready_i(1'b1),
      .valid_o(evt_pick_valid),
      .move_o(evt_move_unused),
      .out_valid_o(evt_out_unused),
      .gnt_o(evt_gnt),
      .idx_o(evt_idx),
      .take_o(evt_take_o),
      .moved_o(evt_moved_unused),
      .full_o(evt_pick_full),
      .load_o(evt_load_unused),
      .next_idx_o(evt_next_idx_unused)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mrel_valid_q <= 1'b0;
      notice_valid_q <= 1'b0;
      drop_q <= 1'b0;
    end else begin
      mrel_valid_q <= evt_pick_valid && |(evt_gnt & mrel_want_i);
      notice_valid_q <= evt_pick_valid && |(evt_gnt & notice_want_i);
      drop_q <= evt_pick_valid && |(evt_gnt & drop_want_i);
    end
  end

  dorl_ram_1r1w #(
      .Depth(NumTrk),
      .Width($bits(trk_pay_t))
  ) u_pay_evt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(adm_wr_valid_i),
      .waddr_i(adm_wr_trk_i),
      .wdata_i(pay_q),
      .re_i(evt_pick_valid),
      .raddr_i(evt_idx),
      .rdata_o(evt_pay)
  );

  assign mrel_valid_o = mrel_valid_q;
  assign mrel_o = evt_pay.addr;
  assign notice_valid_o = notice_valid_q;
  assign notice_o = '{tgt: evt_pay.stash_tgt, addr: evt_pay.addr, part: evt_pay.part};
  assign stash_drop_o = drop_q;

  // the tracker learns which of its events left with the take
  assign evt_take_mrel_o = mrel_valid_q;
  assign evt_take_notice_o = notice_valid_q;
  assign evt_take_drop_o = drop_q;

  // each channel uses only some payload and request fields
  logic unused_fields;
  assign unused_fields = ^{crsp_pay, lrsp_pay, evt_pay, crsp_pick_full, lrsp_pick_full,
                           evt_pick_full, lrsp_moved_unused, evt_moved_unused, crsp_moved,
                           crsp_load_unused, lrsp_load_unused, evt_load_unused,
                           crsp_pick_valid, lrsp_pick_valid, evt_move_unused, evt_out_unused,
                           crsp_next_idx_unused, lrsp_next_idx_unused, evt_next_idx_unused,
                           req_i.op, req_i.admit, req_i.mask, req_i.data, req_i.poison,
                           req_i.port, tp_rsp_i.result, tp_rsp_i.way, tp_rsp_i.line_dirty,
                           tp_rsp_i.line_poison, tp_rsp_i.lost, tp_rsp_i.victim_valid,
                           tp_rsp_i.victim_dirty, tp_rsp_i.victim_poison, tp_rsp_i.victim_tag,
                           tp_rsp_i.victim_part, tp_rsp_i.ways};

  // checks
  `DORL_ASSERT_KNOWN(crsp_valid_known, crsp_valid_o)
  `DORL_ASSERT_KNOWN(lrsp_req_valid_known, lrsp_req_valid_o)
  `DORL_ASSERT_KNOWN(lrsp_read_known, lrsp_read_i)
  `DORL_ASSERT(lrsp_read_trk_in_range, lrsp_read_i |-> (32'(lrsp_read_trk_i) < NumTrk))
  `DORL_ASSERT(crsp_held, crsp_valid_o && !crsp_ready_i |=> crsp_valid_o && $stable(crsp_o))
  `DORL_ASSERT(lrsp_req_held, lrsp_req_valid_o && !lrsp_req_ready_i |=> lrsp_req_valid_o && $stable
                              (lrsp_req_o))
  `DORL_ASSERT(give_not_repeated, (cred_give_d & cred_give_q) == '0)
  `DORL_ASSERT(pop_has_credit, (ctrl_pop & ~head_credit_q) == '0)
  `DORL_ASSERT(data_op_had_credit, trk_rsp_valid && tp_rsp_i.data_op |-> tp_rsp_i.credit)

  // no channel reads the payload of a tracker admitted in the previous cycle
  `DORL_ASSERT(crsp_pay_not_written, crsp_move && crsp_from_trk |->
               !(adm_wr_valid_i && crsp_trk == adm_wr_trk_i))
  `DORL_ASSERT(lrsp_pay_not_written, lrsp_move |-> !(adm_wr_valid_i && lrsp_idx == adm_wr_trk_i))
  `DORL_ASSERT(evt_pay_not_written, evt_pick_valid |-> !(adm_wr_valid_i && evt_idx == adm_wr_trk_i))

`ifdef DORL_ASSERT_ON
  logic [NumTrk-1:0] cred_want_any;
  logic [NumTrk-1:0] cred_want_other_port;

  always_comb begin
    cred_want_any = '0;
    cred_want_other_port = '0;
    for (int p = 0; p < NumPorts; p++) begin
      cred_want_any = cred_want_any | cred_want_i[p];
      for (int n = 0; n < NumTrk; n++) begin
        if (cred_want_i[p][n] && port_i[n] != PortW'(p)) begin
          cred_want_other_port[n] = 1'b1;
        end
      end
    end
  end

  `DORL_ASSERT(give_is_wanted, (cred_give_d & ~cred_want_any) == '0)
  `DORL_ASSERT(cred_want_own_port, cred_want_other_port == '0)
`endif

endmodule
