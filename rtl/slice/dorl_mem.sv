`include "dorl_assert.svh"

module dorl_mem
  import dorl_pkg::*;
#(
    localparam int unsigned WordIdxW = $clog2(WordsPerLine)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic mreq_valid_i,
    input mem_req_t mreq_i,
    output logic mreq_ready_o,

    output line_addr_t lchk_addr_o,
    input logic lchk_busy_i,
    input logic lchk_marked_i,

    output logic mem_arvalid_o,
    input logic mem_arready_i,
    output logic [MemIdW-1:0] mem_arid_o,
    output logic [AddrW-1:0] mem_araddr_o,
    output logic [7:0] mem_arlen_o,
    output logic [2:0] mem_arsize_o,
    output logic [1:0] mem_arburst_o,
    output logic [MemUserW-1:0] mem_aruser_o,

    input logic mem_rvalid_i,
    output logic mem_rready_o,
    input logic [MemIdW-1:0] mem_rid_i,
    input logic [AxiDataW-1:0] mem_rdata_i,
    input logic [1:0] mem_rresp_i,
    input logic mem_rlast_i,
    input logic mem_ruser_i,

    output logic fbeat_valid_o,
    output trk_id_t fbeat_trk_o,
    output logic [WordIdxW-1:0] fbeat_word_o,
    output logic [WordBits-1:0] fbeat_data_o,

    output logic fevt_valid_o,
    output fill_evt_t fevt_o
);

  localparam int unsigned PendEntries = 4;
  localparam int unsigned PendW = $clog2(PendEntries);
  // the line buffer sets its merge poison flag three cycles after a fill beat, so the fill
  // event trails the beat register by that much
  localparam int unsigned FevtLag = 2;

  typedef struct packed {
    logic valid;
    fill_evt_t evt;
  } evt_slot_t;

  // pending reads
  logic [PendEntries-1:0] pend_valid_q;
  logic [PendEntries-1:0] pend_valid_d;
  mem_req_t pend_q[PendEntries];
  logic [PendW-1:0] free_idx;
  logic mreq_ready_q;
  logic mreq_fire;

  // line under the same-line check, and the candidate checked in the cycle before
  logic [PendW-1:0] chk_q;
  logic [PendW-1:0] chk_d;
  logic chk_live_q;
  line_addr_t lchk_addr_q;
  logic [PendW-1:0] cand_q;
  logic cand_live_q;
  logic cand_valid;
  mem_req_t cand;
  logic ar_free;
  logic issue;
  logic finish_marked;

  logic ar_valid_q;
  mem_req_t ar_q;

  // read data
  logic rready_q;
  logic r_fire;
  logic [NumTrk-1:0] beat_q;
  logic [NumTrk-1:0] beat_poison_q;
  logic [NumTrk-1:0] beat_err_q;
  logic [NumTrk-1:0] beat_dec_err_q;
  trk_id_t r_trk;
  logic r_word;
  logic r_poison;
  logic r_err;
  logic r_dec_err;

  logic r1_valid_q;
  trk_id_t r1_trk_q;
  logic r1_word_q;
  logic r1_last_q;
  fill_status_e r1_status_q;
  logic r1_dec_err_q;
  logic [WordBits-1:0] r1_data_q;
  logic unused_rlast;

  evt_slot_t evt_q[FevtLag];
  evt_slot_t fevt_q;
  evt_slot_t fevt_d;

  // table allocation
  always_comb begin
    free_idx = '0;
    for (int i = PendEntries - 1; i >= 0; i--) begin
      if (!pend_valid_q[i]) begin
        free_idx = PendW'(i);
      end
    end
  end

  assign mreq_ready_o = mreq_ready_q;
  assign mreq_fire = mreq_valid_i && mreq_ready_q;

  // The address to check leaves a register and dorl_evict registers its answer, so a line is
  // checked in one cycle and decided in the next. A line allocated in this cycle is not in the
  // table yet and goes to the address register from the request port. The line under the check
  // counts only if it was pending when its address was loaded, because a freed entry that stays
  // picked can be taken by a new read before its decision.
  assign cand_valid = cand_live_q && pend_valid_q[cand_q];
  assign cand = pend_q[cand_q];
  assign ar_free = !ar_valid_q || mem_arready_i;
  assign issue = cand_valid && !lchk_busy_i && !lchk_marked_i && ar_free;
  assign finish_marked = cand_valid && !lchk_busy_i && lchk_marked_i && !evt_q[FevtLag-1].valid;

  always_comb begin
    pend_valid_d = pend_valid_q;
    if (issue || finish_marked) begin
      pend_valid_d[cand_q] = 1'b0;
    end
    if (mreq_fire) begin
      pend_valid_d[free_idx] = 1'b1;
    end
  end

  // rotate to the next pending line every cycle, so a blocked line never holds up others
  always_comb begin
    chk_d = chk_q;
    for (int step = PendEntries; step >= 1; step--) begin
      if (pend_valid_d[PendW'(32'(chk_q)+step)]) begin
        chk_d = PendW'(32'(chk_q) + step);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_valid_q <= '0;
      mreq_ready_q <= 1'b1;
      chk_q <= '0;
      chk_live_q <= 1'b0;
      cand_q <= '0;
      cand_live_q <= 1'b0;
    end else begin
      pend_valid_q <= pend_valid_d;
      mreq_ready_q <= !(&pend_valid_d);
      chk_q <= chk_d;
      chk_live_q <= pend_valid_d[chk_d];
      cand_q <= chk_q;
      cand_live_q <= chk_live_q;
    end
  end

  always_ff @(posedge clk_i) begin
    lchk_addr_q <= (mreq_fire && (free_idx == chk_d)) ? mreq_i.addr : pend_q[chk_d].addr;
  end

  assign lchk_addr_o = lchk_addr_q;

  always_ff @(posedge clk_i) begin
    if (mreq_fire) begin
      pend_q[free_idx] <= mreq_i;
    end
  end

  // read address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (ar_free) begin
      ar_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      ar_q <= cand;
    end
  end

  assign mem_arvalid_o = ar_valid_q;
  assign mem_arid_o = MemIdW'(ar_q.trk);
  assign mem_araddr_o = {ar_q.addr, {LineOffW{1'b0}}};
  assign mem_arlen_o = 8'd1;
  assign mem_arsize_o = 3'd5;
  assign mem_arburst_o = BurstIncr;
  assign mem_aruser_o = MemUserW'(ar_q.part);

  // read data is always taken once out of reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= 1'b1;
    end
  end

  assign mem_rready_o = rready_q;
  assign r_fire = mem_rvalid_i && rready_q;

  // per-tracker beat state
  assign r_trk = trk_id_t'(mem_rid_i);
  assign unused_rlast = mem_rlast_i;
  assign r_word = beat_q[r_trk];
  assign r_poison = mem_ruser_i || beat_poison_q[r_trk];
  assign r_err = (mem_rresp_i != AxiOkay) || beat_err_q[r_trk];
  assign r_dec_err = (mem_rresp_i == AxiDecErr) || beat_dec_err_q[r_trk];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
      beat_poison_q <= '0;
      beat_err_q <= '0;
      beat_dec_err_q <= '0;
    end else if (r_fire) begin
      beat_q[r_trk] <= !r_word;
      beat_poison_q[r_trk] <= r_poison && !r_word;
      beat_err_q[r_trk] <= r_err && !r_word;
      beat_dec_err_q[r_trk] <= r_dec_err && !r_word;
    end
  end

  // beat register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_last_q  <= 1'b0;
    end else begin
      r1_valid_q <= r_fire;
      r1_last_q  <= r_fire && r_word;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      r1_trk_q     <= r_trk;
      r1_word_q    <= r_word;
      r1_dec_err_q <= r_dec_err;
      if (r_err) begin
        r1_status_q <= FillErr;
      end else if (r_poison) begin
        r1_status_q <= FillPoison;
      end else begin
        r1_status_q <= FillOk;
      end
    end
  end

  // the line buffer encodes the beat together with any bytes of a partial write
  always_ff @(posedge clk_i) begin
    r1_data_q <= mem_rdata_i;
  end

  assign fbeat_valid_o = r1_valid_q;
  assign fbeat_trk_o   = r1_trk_q;
  assign fbeat_word_o  = WordIdxW'(r1_word_q);
  assign fbeat_data_o  = r1_data_q;

  // fill events, delayed behind the last beat
  always_comb begin
    fevt_d.valid = 1'b0;
    fevt_d.evt   = evt_q[FevtLag-1].evt;
    if (evt_q[FevtLag-1].valid) begin
      fevt_d.valid = 1'b1;
    end else if (finish_marked) begin
      fevt_d.valid = 1'b1;
      fevt_d.evt.trk = cand.trk;
      fevt_d.evt.status = FillMarked;
      fevt_d.evt.dec_err = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < FevtLag; i++) begin
        evt_q[i] <= '0;
      end
      fevt_q <= '0;
    end else begin
      evt_q[0].valid <= r1_last_q;
      evt_q[0].evt.trk <= r1_trk_q;
      evt_q[0].evt.status <= r1_status_q;
      evt_q[0].evt.dec_err <= r1_dec_err_q;
      for (int i = 1; i < FevtLag; i++) begin
        evt_q[i] <= evt_q[i-1];
      end
      fevt_q <= fevt_d;
    end
  end

  assign fevt_valid_o = fevt_q.valid;
  assign fevt_o = fevt_q.evt;

  // protocol checks
  `DORL_ASSERT_KNOWN(mreq_valid_known, mreq_valid_i)
  `DORL_ASSERT_KNOWN(rvalid_known, mem_rvalid_i)
  `DORL_ASSERT_KNOWN(arready_known, mem_arready_i)
  `DORL_ASSERT(lchk_known, cand_valid |-> !$isunknown({lchk_busy_i, lchk_marked_i}))
  `DORL_ASSERT(mreq_held, mreq_valid_i && !mreq_ready_o |=> mreq_valid_i && $stable(mreq_i))
  `DORL_ASSERT(ready_when_room, mreq_ready_q == !(&pend_valid_q))
  `DORL_ASSERT(ar_kept, mem_arvalid_o && !mem_arready_i |=> mem_arvalid_o)
  `DORL_ASSERT(ar_stable, mem_arvalid_o && !mem_arready_i |=> $stable(ar_q))
  `DORL_ASSERT(rid_in_range, r_fire |-> (32'(mem_rid_i) < NumTrk))
  `DORL_ASSERT(rlast_matches, r_fire |-> (mem_rlast_i == r_word))

`ifdef DORL_ASSERT_ON
  // trackers with a read in flight
  logic [NumTrk-1:0] busy_trk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_trk_q <= '0;
    end else begin
      if (mreq_fire) begin
        busy_trk_q[mreq_i.trk] <= 1'b1;
      end
      if (fevt_q.valid) begin
        busy_trk_q[fevt_q.evt.trk] <= 1'b0;
      end
    end
  end

  // the registered answer belongs to the line that is decided
  line_addr_t asked_q;

  always_ff @(posedge clk_i) begin
    asked_q <= lchk_addr_o;
  end

  `DORL_ASSERT(answer_for_candidate, cand_valid |-> cand.addr == asked_q)
  `DORL_ASSERT(one_read_per_trk, mreq_fire |-> !busy_trk_q[mreq_i.trk])
  `DORL_ASSERT(beat_expected, r_fire |-> busy_trk_q[r_trk])
`endif

endmodule
