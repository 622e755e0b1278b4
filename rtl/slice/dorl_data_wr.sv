`include "dorl_assert.svh"

module dorl_data_wr
  import dorl_pkg::*;
#(
    parameter int unsigned WqDepth   = 4,
    parameter int unsigned NumPairs  = 2,
    parameter int unsigned BankAddrW = 14
) (
    input logic clk_i,
    input logic rst_ni,

    input logic push_i,
    input trk_id_t push_trk_i,
    input logic [SetW-1:0] push_set_i,
    input logic [WayW-1:0] push_way_i,
    input line_addr_t push_addr_i,
    input logic push_poison_i,
    output logic full_o,
    output logic [WqDepth-1:0] queued_o,
    output logic [WqDepth-1:0][SetW-1:0] queued_set_o,
    output logic [WqDepth-1:0][WayW-1:0] queued_way_o,

    output trk_id_t cur_trk_o,
    output logic [SetW-1:0] cur_set_o,
    output logic [WayW-1:0] cur_way_o,
    output line_addr_t cur_addr_o,
    output logic cur_poison_o,
    output logic [WordsPerLine-1:0] cur_part_o,
    input logic hazard_i,
    output logic rmw_want_o,
    input logic rmw_go_i,
    input logic rmw_out_i,
    input logic [WordsPerLine-1:0] rmw_ue_i,
    output logic hold_re_o,
    output logic hold_raddr_o,
    input logic [WordBits-1:0] hold_data_i,

    input logic wback_i,
    input logic wback_next_i,
    input logic wback_later_i,
    input logic [SetW-1:0] wback_set_i,
    input logic [WayW-1:0] wback_way_i,
    input trk_id_t wback_trk_i,
    input code_word_t cor_code_i,
    input ecc_status_e cor_status_i,
    input logic [WordsPerLine-1:0] cor_dirty_i,

    output logic [NumPairs-1:0] word0_now_o,
    output logic [NumPairs-1:0] word1_next_o,
    output logic [NumPairs-1:0][WordsPerLine-1:0] bank_we_o,
    output logic [BankAddrW-1:0] bank_addr_o,
    output code_word_t bank_wdata_o,

    output logic done_o,
    output trk_id_t done_trk_o,
    output ecc_status_e done_status_o,
    output logic [WayW-1:0] done_way_o,

    output trk_id_t lcls_trk_o,
    input logic [WordsPerLine-1:0] lcls_part_i,
    input logic [WordsPerLine-1:0] lcls_empty_i,

    output logic lrd_valid_o,
    output trk_id_t lrd_trk_o,
    input logic lrd_ready_i,
    input code_line_t lrd_data_i,
    input line_mask_t lrd_mask_i,
    input logic [WordsPerLine-1:0] lrd_bad_i
);

  localparam int unsigned WqW = $clog2(WqDepth);
  localparam int unsigned NumSlots = LbufRdLatency + 2;
  localparam int unsigned SlotAhead = LbufRdLatency;
  localparam int unsigned WbackAhead = EccCorLatency - 1;

  typedef logic [BankAddrW-1:0] bank_addr_t;
  typedef logic [WordBits-1:0] word_data_t;

  // one planned use of the write port
  typedef struct packed {
    logic valid;
    logic write;
    logic wback;
    logic pair;
    logic word;
    logic last;
    logic partial;
    bank_addr_t addr;
    trk_id_t trk;
  } wr_slot_t;

  typedef struct packed {
    trk_id_t trk;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    line_addr_t addr;
    logic poison;
  } wr_op_t;

  typedef enum logic [1:0] {
    EngStart = 2'd0,
    EngRmw   = 2'd1,
    EngWrite = 2'd2
  } eng_state_e;

  function automatic ecc_status_e worse(ecc_status_e a, ecc_status_e b);
    return (a > b) ? a : b;
  endfunction

  function automatic bank_addr_t bank_addr_of(logic [SetW-2:0] row, logic [WayW-1:0] way);
    return {row, way};
  endfunction

  // write queue and engine
  wr_op_t wq_q[WqDepth];
  logic [WqDepth-1:0] wq_valid_q;
  logic [WqW:0] wq_head_q;
  logic [WqW:0] wq_cur_q;
  logic [WqW:0] wq_tail_q;
  logic wq_full;
  logic wq_pop;
  wr_op_t cur_op;
  wr_op_t cur_op_q;
  wr_op_t push_op;
  eng_state_e eng_state_q;
  eng_state_e eng_state_d;
  logic [WqW:0] wq_cur_d;
  logic [WqW-1:0] cls_idx_d;
  trk_id_t lcls_trk_q;
  logic [WordsPerLine-1:0] eng_part_q;
  logic [WordsPerLine-1:0] eng_empty_q;
  logic [WordsPerLine-1:0] cls_part_q;
  logic [WordsPerLine-1:0] cls_empty_q;
  logic [WqW:0] cls_idx;
  logic [WqW:0] cls_idx_q;
  logic cls_valid_q;
  logic cls_fresh;
  logic eng_writes_pending;
  logic eng_rmw_want;
  logic eng_slot_free;
  logic eng_plan;
  logic lrd_take;
  logic lrd_valid_q;

  // write port
  wr_slot_t slot_q[NumSlots];
  wr_slot_t slot_d[NumSlots];
  wr_slot_t slot_plan[WordsPerLine];
  wr_slot_t slot_now;
  logic [LbufRdLatency:0] lrd_pipe_q;
  logic lbuf_word_valid;
  code_word_t lbuf_code;
  logic [WordBytes-1:0] lbuf_mask;
  logic lbuf_bad0_q;
  logic lbuf_write0_q;
  code_word_t lbuf_code1_q;
  logic [WordBytes-1:0] lbuf_mask1_q;
  logic lbuf_bad1_q;
  word_data_t merged;
  code_word_t merged_code;
  ecc_status_e word_status;
  ecc_status_e op_status;
  ecc_status_e eng_acc_q;
  logic wr_go;
  code_word_t wr_code;
  logic wr_done;

  // write queue
  assign wq_full = (wq_tail_q - wq_head_q) == (WqW + 1)'(WqDepth);
  assign cur_op = cur_op_q;
  assign push_op = '{
          trk: push_trk_i,
          set: push_set_i,
          way: push_way_i,
          addr: push_addr_i,
          poison: push_poison_i
      };

  // The engine looks up the classes of the op after the one it is writing, so that a line
  // without a partial word starts two cycles after the previous one.
  assign cls_idx = (eng_state_q == EngStart) ? wq_cur_q : wq_cur_q + 1'b1;
  assign lcls_trk_o = lcls_trk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_valid_q <= '0;
      wq_head_q  <= '0;
      wq_tail_q  <= '0;
      for (int i = 0; i < WqDepth; i++) begin
        wq_q[i] <= '0;
      end
    end else begin
      if (wq_pop) begin
        wq_valid_q[wq_head_q[WqW-1:0]] <= 1'b0;
        wq_head_q <= wq_head_q + 1'b1;
      end
      if (push_i) begin
        wq_valid_q[wq_tail_q[WqW-1:0]] <= 1'b1;
        wq_q[wq_tail_q[WqW-1:0]] <= push_op;
        wq_tail_q <= wq_tail_q + 1'b1;
      end
    end
  end

  always_comb begin
    eng_writes_pending = 1'b0;
    for (int k = 0; k < NumSlots; k++) begin
      if (slot_q[k].valid && !slot_q[k].wback) begin
        eng_writes_pending = 1'b1;
      end
    end
  end

  // The word classes of the op are registered before the engine uses them, to keep the line
  // buffer lookup off the read-port path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cls_part_q  <= '0;
      cls_empty_q <= '0;
      cls_idx_q   <= '0;
      cls_valid_q <= 1'b0;
    end else begin
      cls_part_q  <= lcls_part_i;
      cls_empty_q <= lcls_empty_i;
      cls_idx_q   <= cls_idx;
      cls_valid_q <= (cls_idx != wq_tail_q);
    end
  end

  assign cls_fresh = cls_valid_q && (cls_idx_q == wq_cur_q);

  // a read-modify-write reads the array only after every older write has landed
  assign eng_rmw_want = (eng_state_q == EngStart) && cls_fresh && !hazard_i && (|cls_part_q) &&
      !eng_writes_pending;

  // A line takes two write slots, word 0 SlotAhead cycles after its read and word 1 next. The
  // request is registered a cycle ahead, so a write-back decided in the cycle after the take is
  // not yet known. The request is withheld while a read that may write back is one cycle from
  // its decision, and a take never has to be undone.
  assign eng_slot_free = !slot_q[SlotAhead].valid && !slot_q[SlotAhead+1].valid && !wback_i;
  assign lrd_valid_o = lrd_valid_q;
  assign lrd_trk_o = cur_op.trk;
  assign lrd_take = lrd_valid_q && lrd_ready_i;
  assign eng_plan = lrd_take;

  always_comb begin
    eng_state_d = eng_state_q;
    wq_cur_d = wq_cur_q;
    unique case (eng_state_q)
      EngStart: begin
        if (cls_fresh && !hazard_i && !(|cls_part_q)) begin
          eng_state_d = EngWrite;
        end else if (rmw_go_i) begin
          eng_state_d = EngRmw;
        end
      end
      EngRmw: begin
        if (rmw_out_i) begin
          eng_state_d = EngWrite;
        end
      end
      default: begin
        if (eng_plan) begin
          eng_state_d = EngStart;
          wq_cur_d = wq_cur_q + 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_state_q <= EngStart;
      eng_part_q <= '0;
      eng_empty_q <= '0;
      wq_cur_q <= '0;
    end else begin
      eng_state_q <= eng_state_d;
      wq_cur_q <= wq_cur_d;
      if ((eng_state_q == EngStart) && (eng_state_d != EngStart)) begin
        eng_part_q  <= (eng_state_d == EngRmw) ? cls_part_q : '0;
        eng_empty_q <= cls_empty_q;
      end
    end
  end

  // The op under the engine and the tracker number for the class lookup are kept in registers,
  // loaded from the queue slot they will point at, to keep the queue read off the read start and
  // off the line buffer port.
  assign cls_idx_d = (eng_state_d == EngStart) ? wq_cur_d[WqW-1:0] : wq_cur_d[WqW-1:0] + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_op_q   <= '0;
      lcls_trk_q <= '0;
    end else begin
      if (push_i && (wq_tail_q[WqW-1:0] == wq_cur_d[WqW-1:0])) begin
        cur_op_q <= push_op;
      end else begin
        cur_op_q <= wq_q[wq_cur_d[WqW-1:0]];
      end
      if (push_i && (wq_tail_q[WqW-1:0] == cls_idx_d)) begin
        lcls_trk_q <= push_trk_i;
      end else begin
        lcls_trk_q <= wq_q[cls_idx_d].trk;
      end
    end
  end

  // write-port schedule, the engine plans SlotAhead cycles out and a write-back WbackAhead out
  always_comb begin
    for (int w = 0; w < WordsPerLine; w++) begin
      slot_plan[w] = '{
          valid: 1'b1,
          write: !eng_empty_q[w],
          wback: 1'b0,
          pair: cur_op.set[0],
          word: 1'(w),
          last: (w == WordsPerLine - 1),
          partial: eng_part_q[w],
          addr: bank_addr_of(cur_op.set[SetW-1:1], cur_op.way),
          trk: cur_op.trk
      };
    end
  end

  always_comb begin
    for (int k = 0; k < NumSlots - 1; k++) begin
      slot_d[k] = slot_q[k+1];
    end
    slot_d[NumSlots-1] = '0;
    if (eng_plan) begin
      for (int w = 0; w < WordsPerLine; w++) begin
        slot_d[SlotAhead-1+w] = slot_plan[w];
      end
    end
    if (wback_i) begin
      for (int w = 0; w < WordsPerLine; w++) begin
        slot_d[WbackAhead-1+w] = '{
            valid: 1'b1,
            write: 1'b1,
            wback: 1'b1,
            pair: wback_set_i[0],
            word: 1'(w),
            last: 1'b0,
            partial: 1'b0,
            addr: bank_addr_of(wback_set_i[SetW-1:1], wback_way_i),
            trk: wback_trk_i
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NumSlots; k++) begin
        slot_q[k] <= '0;
      end
      lrd_valid_q <= 1'b0;
    end else begin
      for (int k = 0; k < NumSlots; k++) begin
        slot_q[k] <= slot_d[k];
      end
      lrd_valid_q <= (eng_state_d == EngWrite) && !slot_d[SlotAhead].valid &&
          !slot_d[SlotAhead+1].valid && !wback_next_i && !wback_later_i;
    end
  end

  assign slot_now = slot_q[0];

  // line buffer words arrive LbufRdLatency cycles after the request, in their write cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lrd_pipe_q <= '0;
    end else begin
      lrd_pipe_q <= {lrd_pipe_q[LbufRdLatency-1:0], eng_plan};
    end
  end

  assign lbuf_word_valid = lrd_pipe_q[LbufRdLatency-1+32'(slot_now.word)];

  // word 1 of the line is written one cycle after word 0
  always_ff @(posedge clk_i) begin
    lbuf_code1_q  <= lrd_data_i[1];
    lbuf_mask1_q  <= lrd_mask_i[WordBytes+:WordBytes];
    lbuf_bad0_q   <= lrd_bad_i[0];
    lbuf_bad1_q   <= lrd_bad_i[1];
    lbuf_write0_q <= slot_now.write;
  end

  assign lbuf_code = slot_now.word ? lbuf_code1_q : lrd_data_i[0];
  assign lbuf_mask = slot_now.word ? lbuf_mask1_q : lrd_mask_i[WordBytes-1:0];

  // merge a partial word over the held old word and encode
  always_comb begin
    for (int b = 0; b < WordBytes; b++) begin
      merged[8*b+:8] = lbuf_mask[b] ? lbuf_code[8*b+:8] : hold_data_i[8*b+:8];
    end
  end

  dorl_ecc_enc u_enc (
      .data_i(merged),
      .code_o(merged_code)
  );

  // The check flags of both words are registered and counted with word 1, to keep the line
  // buffer's syndrome units off the status path.
  assign word_status = ((slot_now.partial && rmw_ue_i[slot_now.word]) || (slot_now.word &&
      ((lbuf_write0_q && lbuf_bad0_q) || (slot_now.write && lbuf_bad1_q)))) ?
      EccUncorrectable : EccClean;
  assign op_status = worse(eng_acc_q, word_status);
  assign wr_go = slot_now.valid && slot_now.write &&
      (!slot_now.wback || (cor_status_i == EccCorrected));

  // A whole word keeps the line buffer's codeword, so a bit flipped in the buffer stays visible to
  // the array's own check instead of being sealed under new check bits.
  always_comb begin
    if (slot_now.wback) begin
      wr_code = cor_code_i;
    end else if (slot_now.partial) begin
      wr_code = merged_code;
    end else begin
      wr_code = lbuf_code;
    end
  end

  for (genvar p = 0; p < NumPairs; p++) begin : g_wr_pair
    for (genvar w = 0; w < WordsPerLine; w++) begin : g_wr_word
      assign bank_we_o[p][w] = wr_go && (slot_now.pair == 1'(p)) && (slot_now.word == 1'(w));
    end
  end

  assign wr_done = slot_now.valid && !slot_now.wback && slot_now.last;
  assign wq_pop  = wr_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      eng_acc_q <= EccClean;
    end else if (slot_now.valid && !slot_now.wback) begin
      eng_acc_q <= slot_now.last ? EccClean : op_status;
    end
  end


  // queue and engine state seen by the read side
  assign full_o = wq_full;

  for (genvar i = 0; i < WqDepth; i++) begin : g_queued
    assign queued_o[i] = wq_valid_q[i];
    assign queued_set_o[i] = wq_q[i].set;
    assign queued_way_o[i] = wq_q[i].way;
  end

  assign cur_trk_o = cur_op.trk;
  assign cur_set_o = cur_op.set;
  assign cur_way_o = cur_op.way;
  assign cur_addr_o = cur_op.addr;
  assign cur_poison_o = cur_op.poison;
  assign cur_part_o = cls_part_q;
  assign rmw_want_o = eng_rmw_want;

  // the word for a partial write is read in the cycle before its slot
  assign hold_re_o = slot_q[1].valid && slot_q[1].partial;
  assign hold_raddr_o = slot_q[1].word;

  // a read starting on a pair meets a word-0 write there now or a word-1 write next cycle
  for (genvar p = 0; p < NumPairs; p++) begin : g_pair_busy
    assign word0_now_o[p] = slot_q[0].valid && slot_q[0].write && !slot_q[0].word &&
        (slot_q[0].pair == 1'(p));
    assign word1_next_o[p] = slot_q[1].valid && slot_q[1].write && slot_q[1].word &&
        (slot_q[1].pair == 1'(p));
  end

  assign bank_addr_o = slot_now.addr;
  assign bank_wdata_o = wr_code;

  assign done_o = wr_done;
  assign done_trk_o = slot_now.trk;
  assign done_status_o = op_status;
  assign done_way_o = slot_now.addr[WayW-1:0];

  // read only by assertions
  logic unused_checks;
  assign unused_checks = ^{lbuf_word_valid, cor_dirty_i};

  `DORL_ASSERT(plan_slot_free, eng_plan |-> eng_slot_free)
  `DORL_ASSERT(plan_before_wback, eng_plan |=> !wback_i)
  `DORL_ASSERT(wback_slots_free, wback_i |-> !slot_q[WbackAhead].valid)
  `DORL_ASSERT(engine_word_arrives,
               slot_now.valid && slot_now.write && !slot_now.wback |-> lbuf_word_valid)
  `DORL_ASSERT(wback_word_aligned, slot_now.valid && slot_now.wback |-> cor_dirty_i[slot_now.word])
  `DORL_ASSERT(rmw_after_writes, rmw_go_i |-> (wq_cur_q == wq_head_q))
  `DORL_ASSERT(rmw_one_at_a_time, rmw_out_i |-> (eng_state_q == EngRmw))
  `DORL_ASSERT(queue_order, wq_pop |-> wq_valid_q[wq_head_q[WqW-1:0]] && (wq_head_q != wq_cur_q))
  `DORL_ASSERT(no_push_when_full, push_i |-> !wq_full)
  `DORL_ASSERT(cur_op_matches, cur_op_q == wq_q[wq_cur_q[WqW-1:0]])
  `DORL_ASSERT(lcls_trk_matches, lcls_trk_q == wq_q[cls_idx[WqW-1:0]].trk)
  `DORL_ASSERT_KNOWN(lrd_valid_known, lrd_valid_o)

endmodule
