`include "dorl_assert.svh"

module dorl_data
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,

    input logic hop_valid_i,
    input data_op_t hop_i,
    output logic hop_ready_o,
    input logic dop_valid_i,
    input data_op_t dop_i,
    output logic dop_ready_o,
    input logic sop_dop_valid_i,
    input data_op_t sop_dop_i,
    output logic sop_dop_ready_o,
    output logic devt_valid_o,
    output data_evt_t devt_o,
    output logic [WayW-1:0] devt_way_o,

    output logic drsp_valid_o,
    output line_rsp_t drsp_o,

    output trk_id_t lcls_trk_o,
    input logic [WordsPerLine-1:0] lcls_part_i,
    input logic [WordsPerLine-1:0] lcls_empty_i,

    output logic lrd_valid_o,
    output trk_id_t lrd_trk_o,
    input logic lrd_ready_i,
    input code_line_t lrd_data_i,
    input line_mask_t lrd_mask_i,
    input logic [WordsPerLine-1:0] lrd_bad_i,

    output logic lwr_valid_o,
    output trk_id_t lwr_trk_o,
    output code_line_t lwr_data_o,

    output logic vwr_valid_o,
    output victim_t vwr_o,

    output logic data_err_valid_o,
    output err_evt_t data_err_o,
    output line_addr_t data_err_addr_o
);

  localparam int unsigned NumPairs = 2;
  localparam int unsigned BankDepth = NumSets / NumPairs * NumWays;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned WqDepth = 4;
  localparam int unsigned InflightMax = 8;
  localparam int unsigned SynW = $bits(ecc_syn_t);

  typedef logic [BankAddrW-1:0] bank_addr_t;
  typedef logic [WordBits-1:0] word_data_t;

  // a line in the read pipeline, DoWrLbuf marks the array read of a read-modify-write, whose
  // poison bit is that of the line it reads
  typedef struct packed {
    data_op_t op;
    logic [WordsPerLine-1:0] used;
  } rd_line_t;

  typedef struct packed {
    logic valid;
    logic word;
    logic pair;
    logic used;
  } rd_beat_t;

  if (WordsPerLine != 2) begin : g_words_check
    $error("dorl_data moves a line as two words");
  end

  function automatic ecc_status_e worse(ecc_status_e a, ecc_status_e b);
    return (a > b) ? a : b;
  endfunction

  function automatic bank_addr_t bank_addr_of(logic [SetW-2:0] row, logic [WayW-1:0] way);
    return {row, way};
  endfunction

  // reads whose corrected words are written back
  function automatic logic writes_back(data_op_e op);
    return (op == DoRdRsp) || (op == DoRdLbuf) || (op == DoRdScrub) || (op == DoRdKeep);
  endfunction

  function automatic logic to_victim(data_op_e op);
    return (op == DoRdVictim) || (op == DoRdKeep);
  endfunction

  // op intake
  logic room;
  logic take;
  logic rmw_go;
  logic rd_go;
  rd_line_t rd_line;
  logic rd_second_q;
  logic [NumPairs-1:0] word0_now;
  logic [NumPairs-1:0] word1_next;

  // read pipeline
  rd_line_t line_a_q;
  rd_line_t line_b_q;
  rd_line_t line_c_q;
  rd_line_t line_d_q;
  logic line_a_valid_q;
  logic line_b_valid_q;
  logic move_ab;
  rd_beat_t beat_req;
  rd_beat_t beat1_q;
  rd_beat_t beat2_q;
  code_word_t bank_rdata[NumPairs][WordsPerLine];
  code_word_t code2;
  ecc_syn_t syn2;
  logic zero2;
  logic syn_valid_q;
  logic syn_word_q;
  code_word_t syn_code_q;
  ecc_syn_t syn_q;
  logic syn_zero_q;
  code_word_t hold0_code_q;
  logic hold0_zero_q;
  logic decide;
  logic clean_out;
  logic dirty;
  logic [3:0] dirty_q;
  logic cor_valid;
  code_word_t cor_code;
  ecc_status_e cor_status;
  ecc_syn_t cor_syn;
  ecc_status_e cor0_status_q;
  logic cor_out;

  // line output
  logic out_valid;
  rd_line_t out_line;
  code_line_t out_code;
  ecc_status_e out_status[WordsPerLine];
  ecc_status_e out_worst;
  logic out_poison;
  logic out_rmw;
  logic wback_now;
  logic dirty_next;
  logic wback_next;
  logic wback_later;

  // port registers
  logic cor_next;
  logic clean_next;
  data_op_t port_op;
  code_word_t cor_code_next;
  ecc_status_e cor_status_next;
  logic port_valid;
  logic port_poison;
  logic drsp_valid_q;
  logic lwr_valid_q;
  logic vwr_valid_q;
  data_op_t port_op_q;
  code_word_t port_code1_q;
  logic port_poison_q;

  // write side
  logic wq_full;
  logic wq_push;
  trk_id_t wq_trk;
  logic [SetW-1:0] wq_push_set;
  logic [WayW-1:0] wq_push_way;
  line_addr_t wq_addr;
  logic wq_poison;
  logic [WqDepth-1:0] wq_valid;
  logic [WqDepth-1:0][SetW-1:0] wq_set;
  logic [WqDepth-1:0][WayW-1:0] wq_way;
  trk_id_t cur_trk;
  logic [SetW-1:0] cur_set;
  logic [WayW-1:0] cur_way;
  line_addr_t cur_addr;
  logic cur_poison;
  logic [WordsPerLine-1:0] cur_part;
  logic eng_hazard;
  logic eng_rmw_want;
  logic hold_we;
  logic hold_waddr;
  word_data_t hold_wdata;
  logic hold_re;
  logic hold_raddr;
  word_data_t hold_data;
  logic [WordsPerLine-1:0] hold_ue_q;
  logic [NumPairs-1:0][WordsPerLine-1:0] wr_bank;
  bank_addr_t wr_addr;
  code_word_t wr_code;
  trk_id_t wr_done_trk;
  ecc_status_e wr_done_status;
  logic [WayW-1:0] wr_done_way;

  // events
  logic rd_done;
  logic wr_done;
  logic err_poisoned;
  logic err_now;
  logic unused_checks;

  dorl_data_in #(
      .WqDepth (WqDepth),
      .NumPairs(NumPairs)
  ) u_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hop_valid_i    (hop_valid_i),
      .hop_i          (hop_i),
      .hop_ready_o    (hop_ready_o),
      .dop_valid_i    (dop_valid_i),
      .dop_i          (dop_i),
      .dop_ready_o    (dop_ready_o),
      .sop_dop_valid_i(sop_dop_valid_i),
      .sop_dop_i      (sop_dop_i),
      .sop_dop_ready_o(sop_dop_ready_o),
      .wq_full_i      (wq_full),
      .wq_valid_i     (wq_valid),
      .wq_set_i       (wq_set),
      .wq_way_i       (wq_way),
      .cur_trk_i      (cur_trk),
      .cur_set_i      (cur_set),
      .cur_way_i      (cur_way),
      .cur_addr_i     (cur_addr),
      .cur_poison_i   (cur_poison),
      .cur_part_i     (cur_part),
      .rmw_want_i     (eng_rmw_want),
      .word0_now_i    (word0_now),
      .word1_next_i   (word1_next),
      .rd_second_i    (rd_second_q),
      .room_i         (room),
      .line_a_valid_i (line_a_valid_q),
      .line_a_i       (line_a_q.op),
      .line_b_valid_i (line_b_valid_q),
      .line_b_i       (line_b_q.op),
      .line_c_i       (line_c_q.op),
      .line_d_i       (line_d_q.op),
      .dirty_i        (dirty),
      .dirty_q_i      (dirty_q),
      .eng_hazard_o   (eng_hazard),
      .rmw_go_o       (rmw_go),
      .rd_go_o        (rd_go),
      .rd_op_o        (rd_line.op),
      .rd_used_o      (rd_line.used),
      .wq_push_o      (wq_push),
      .wq_trk_o       (wq_trk),
      .wq_set_o       (wq_push_set),
      .wq_way_o       (wq_push_way),
      .wq_addr_o      (wq_addr),
      .wq_poison_o    (wq_poison),
      .take_o         (take)
  );

  // word 0 is read in the start cycle and word 1 in the next
  always_comb begin
    beat_req = '0;
    if (rd_go) begin
      beat_req = '{valid: 1'b1, word: 1'b0, pair: rd_line.op.set[0], used: rd_line.used[0]};
    end else if (rd_second_q) begin
      beat_req = '{valid: 1'b1, word: 1'b1, pair: line_a_q.op.set[0], used: line_a_q.used[1]};
    end
  end

  // banks, set[0] picks the pair and the word picks the bank
  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    for (genvar w = 0; w < WordsPerLine; w++) begin : g_word
      logic rd_req;
      logic wr_req;
      bank_addr_t rd_addr;

      assign rd_req = beat_req.valid && (beat_req.pair == 1'(p)) && (beat_req.word == 1'(w));
      assign wr_req = wr_bank[p][w];
      assign rd_addr = (w == 0) ? bank_addr_of(
          rd_line.op.set[SetW-1:1], rd_line.op.way
      ) : bank_addr_of(
          line_a_q.op.set[SetW-1:1], line_a_q.op.way
      );

      dorl_ram_sp #(
          .Depth(BankDepth),
          .Width(CodeBits),
          .Kind (1)
      ) u_bank (
          .clk_i(clk_i),
          .rst_ni(rst_ni),
          .req_i(rd_req || wr_req),
          .we_i(wr_req),
          .addr_i(wr_req ? wr_addr : rd_addr),
          .wdata_i(wr_code),
          .rdata_o(bank_rdata[p][w])
      );

      `DORL_ASSERT(bank_one_access, !(rd_req && wr_req))
    end
  end

  // read pipeline control
  assign move_ab = beat2_q.valid && !beat2_q.word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_second_q <= 1'b0;
      line_a_valid_q <= 1'b0;
      line_b_valid_q <= 1'b0;
      line_a_q <= '0;
      line_b_q <= '0;
      line_c_q <= '0;
      line_d_q <= '0;
      beat1_q <= '0;
      beat2_q <= '0;
      syn_valid_q <= 1'b0;
      syn_word_q <= 1'b0;
      dirty_q <= '0;
    end else begin
      rd_second_q <= rd_go;
      beat1_q <= beat_req;
      beat2_q <= beat1_q;
      syn_valid_q <= beat2_q.valid;
      syn_word_q <= beat2_q.word;
      dirty_q <= {dirty_q[2:0], dirty};

      if (rd_go) begin
        line_a_q <= rd_line;
        line_a_valid_q <= 1'b1;
      end else if (move_ab) begin
        line_a_valid_q <= 1'b0;
      end

      if (move_ab) begin
        line_b_q <= line_a_q;
        line_b_valid_q <= 1'b1;
      end else if (decide) begin
        line_b_valid_q <= 1'b0;
      end

      if (dirty) begin
        line_c_q <= line_b_q;
      end
      if (dirty_q[1]) begin
        line_d_q <= line_c_q;
      end
    end
  end

  // syndrome of the word leaving the array, an unused word of a read-modify-write counts as clean
  assign code2 = bank_rdata[beat2_q.pair][beat2_q.word];

  dorl_ecc_syn u_syn (
      .code_i(code2),
      .syn_o (syn2),
      .zero_o(zero2)
  );

  always_ff @(posedge clk_i) begin
    syn_code_q <= code2;
    syn_q <= beat2_q.used ? syn2 : '0;
    syn_zero_q <= zero2 || !beat2_q.used;
    if (dirty_q[2]) begin
      hold0_code_q <= cor_code;
    end else if (syn_valid_q && !syn_word_q) begin
      hold0_code_q <= syn_code_q;
      hold0_zero_q <= syn_zero_q;
    end
  end

  // both syndromes are known once word 1 is in the syndrome register
  assign decide = syn_valid_q && syn_word_q;
  assign clean_out = decide && hold0_zero_q && syn_zero_q;
  assign dirty = decide && !(hold0_zero_q && syn_zero_q);

  // every word enters the corrector, and only a dirty line takes its output
  dorl_ecc_cor #(
      .MetaWidth(SynW)
  ) u_cor (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .valid_i(syn_valid_q),
      .code_i(syn_code_q),
      .syn_i(syn_q),
      .meta_i(syn_q),
      .valid_o(cor_valid),
      .code_o(cor_code),
      .status_o(cor_status),
      .meta_o(cor_syn),
      .code_next_o(cor_code_next),
      .status_next_o(cor_status_next)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cor0_status_q <= EccClean;
    end else if (dirty_q[2]) begin
      cor0_status_q <= cor_status;
    end
  end

  assign cor_out = dirty_q[3];

  // Output, clean from the syndrome registers or corrected four cycles later. The word-0 hold
  // register is free while a corrected line leaves, because no read starts in the dirty line's
  // decision cycle, so it also keeps the corrected word 0.
  assign out_valid = clean_out || cor_out;
  assign out_line = cor_out ? line_d_q : line_b_q;
  assign out_code[0] = hold0_code_q;
  assign out_code[1] = cor_out ? cor_code : syn_code_q;
  assign out_status[0] = cor_out ? cor0_status_q : EccClean;
  assign out_status[1] = cor_out ? cor_status : EccClean;
  assign out_worst = worse(out_status[0], out_status[1]);
  assign out_poison = out_line.op.poison || (out_worst == EccUncorrectable);
  assign out_rmw = out_valid && (out_line.op.op == DoWrLbuf);

  // Every port toward the response queue, the line buffer and the victim buffer leaves a flop.
  // The flops load the line that reaches the output in the next cycle, so no latency is added.
  assign cor_next = dirty_q[2];
  assign clean_next = beat2_q.valid && beat2_q.word && syn_zero_q && (zero2 || !beat2_q.used);
  assign port_valid = clean_next || cor_next;
  assign port_op = cor_next ? line_d_q.op : line_b_q.op;
  assign port_poison = port_op.poison || (cor_next && ((cor_status == EccUncorrectable) ||
      (cor_status_next == EccUncorrectable)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drsp_valid_q <= 1'b0;
      lwr_valid_q  <= 1'b0;
      vwr_valid_q  <= 1'b0;
    end else begin
      drsp_valid_q <= port_valid && (port_op.op == DoRdRsp);
      lwr_valid_q  <= port_valid && (port_op.op == DoRdLbuf);
      vwr_valid_q  <= port_valid && to_victim(port_op.op);
    end
  end

  always_ff @(posedge clk_i) begin
    port_op_q     <= port_op;
    port_code1_q  <= cor_next ? cor_code_next : code2;
    port_poison_q <= port_poison;
  end

  assign drsp_valid_o = drsp_valid_q;
  assign drsp_o = '{
          kind: RspData,
          status: StsOk,
          poison: port_poison_q,
          data: {port_code1_q, hold0_code_q},
          port: port_op_q.port,
          src: port_op_q.src,
          txn: port_op_q.txn,
          slice: slice_id_i
      };

  assign lwr_valid_o = lwr_valid_q;
  assign lwr_trk_o = port_op_q.trk;
  assign lwr_data_o = {port_code1_q, hold0_code_q};

  assign vwr_valid_o = vwr_valid_q;
  assign vwr_o = '{
          addr: port_op_q.addr,
          part: port_op_q.part,
          data: {port_code1_q, hold0_code_q},
          poison: port_poison_q,
          maint: port_op_q.maint
      };

  // the old line of a read-modify-write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_ue_q <= '0;
    end else if (out_rmw) begin
      for (int w = 0; w < WordsPerLine; w++) begin
        hold_ue_q[w] <= (out_status[w] == EccUncorrectable);
      end
    end
  end

  // Both words are written as they pass the syndrome register and again from the corrector if
  // the line is dirty. Only one read-modify-write is in the pipeline at a time, so the two sources
  // never meet.
  always_comb begin
    hold_we = 1'b0;
    hold_waddr = syn_word_q;
    hold_wdata = syn_code_q[WordBits-1:0];
    if ((|dirty_q[3:2]) && (line_d_q.op.op == DoWrLbuf)) begin
      hold_we = 1'b1;
      hold_waddr = dirty_q[3];
      hold_wdata = cor_code[WordBits-1:0];
    end else if (syn_valid_q && line_b_valid_q && (line_b_q.op.op == DoWrLbuf)) begin
      hold_we = 1'b1;
    end
  end

  dorl_ram_1r1w #(
      .Depth(WordsPerLine),
      .Width(WordBits)
  ) u_hold (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(hold_we),
      .waddr_i(hold_waddr),
      .wdata_i(hold_wdata),
      .re_i(hold_re),
      .raddr_i(hold_raddr),
      .rdata_o(hold_data)
  );

  // a dirty demand or scrub read writes its fixed words back as they leave the corrector
  assign wback_now   = dirty && writes_back(line_b_q.op.op);
  assign dirty_next  = beat2_q.valid && beat2_q.word && !(syn_zero_q && (zero2 || !beat2_q.used));
  assign wback_next  = dirty_next && writes_back(line_b_q.op.op);
  assign wback_later = beat1_q.valid && beat1_q.word && writes_back(line_a_q.op.op);

  // write side
  dorl_data_wr #(
      .WqDepth  (WqDepth),
      .NumPairs (NumPairs),
      .BankAddrW(BankAddrW)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_i       (wq_push),
      .push_trk_i   (wq_trk),
      .push_set_i   (wq_push_set),
      .push_way_i   (wq_push_way),
      .push_addr_i  (wq_addr),
      .push_poison_i(wq_poison),
      .full_o       (wq_full),
      .queued_o     (wq_valid),
      .queued_set_o (wq_set),
      .queued_way_o (wq_way),
      .cur_trk_o    (cur_trk),
      .cur_set_o    (cur_set),
      .cur_way_o    (cur_way),
      .cur_addr_o   (cur_addr),
      .cur_poison_o (cur_poison),
      .cur_part_o   (cur_part),
      .hazard_i     (eng_hazard),
      .rmw_want_o   (eng_rmw_want),
      .rmw_go_i     (rmw_go),
      .rmw_out_i    (out_rmw),
      .rmw_ue_i     (hold_ue_q),
      .hold_re_o    (hold_re),
      .hold_raddr_o (hold_raddr),
      .hold_data_i  (hold_data),
      .wback_i      (wback_now),
      .wback_next_i (wback_next),
      .wback_later_i(wback_later),
      .wback_set_i  (line_b_q.op.set),
      .wback_way_i  (line_b_q.op.way),
      .wback_trk_i  (line_b_q.op.trk),
      .cor_code_i   (cor_code),
      .cor_status_i (cor_status),
      .cor_dirty_i  (dirty_q[3:2]),
      .word0_now_o  (word0_now),
      .word1_next_o (word1_next),
      .bank_we_o    (wr_bank),
      .bank_addr_o  (wr_addr),
      .bank_wdata_o (wr_code),
      .done_o       (wr_done),
      .done_trk_o   (wr_done_trk),
      .done_status_o(wr_done_status),
      .done_way_o   (wr_done_way),
      .lcls_trk_o   (lcls_trk_o),
      .lcls_part_i  (lcls_part_i),
      .lcls_empty_i (lcls_empty_i),
      .lrd_valid_o  (lrd_valid_o),
      .lrd_trk_o    (lrd_trk_o),
      .lrd_ready_i  (lrd_ready_i),
      .lrd_data_i   (lrd_data_i),
      .lrd_mask_i   (lrd_mask_i),
      .lrd_bad_i    (lrd_bad_i)
  );

  // A read of a line that is already poisoned logs no uncorrectable word, because the line was
  // counted when it was poisoned. The array read of a read-modify-write carries the poison of the
  // line it reads. The data event still carries the class.
  assign err_poisoned = line_d_q.op.poison && (cor_status == EccUncorrectable);
  assign err_now = (|dirty_q[3:2]) && (cor_status != EccClean) && !err_poisoned;
  assign rd_done = out_valid && !out_rmw;

  dorl_data_evt #(
      .InflightMax(InflightMax)
  ) u_evt (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .take_i(take),
      .room_o(room),
      .rd_done_i(rd_done),
      .rd_evt_i('{trk: out_line.op.trk, status: out_worst}),
      .rd_way_i(out_line.op.way),
      .wr_done_i(wr_done),
      .wr_evt_i('{trk: wr_done_trk, status: wr_done_status}),
      .wr_way_i(wr_done_way),
      .err_i(err_now),
      .err_evt_i(
      '{
          cls: (cor_status == EccUncorrectable) ? ErrDataUe : ErrDataCe,
          set: line_d_q.op.set,
          way: line_d_q.op.way,
          word: dirty_q[3],
          syn: cor_syn,
          source: line_d_q.op.source
      }
      ),
      .err_addr_i(line_d_q.op.addr),
      .devt_valid_o(devt_valid_o),
      .devt_o(devt_o),
      .devt_way_o(devt_way_o),
      .data_err_valid_o(data_err_valid_o),
      .data_err_o(data_err_o),
      .data_err_addr_o(data_err_addr_o)
  );

  // read only by assertions
  assign unused_checks = ^{out_line.used};

  `DORL_ASSERT(one_output, !(clean_out && cor_out))
  `DORL_ASSERT(wback_foreseen, wback_now == $past(wback_next))
  `DORL_ASSERT(drsp_registered, drsp_valid_q == (out_valid && (out_line.op.op == DoRdRsp)))
  `DORL_ASSERT(lwr_registered, lwr_valid_q == (out_valid && (out_line.op.op == DoRdLbuf)))
  `DORL_ASSERT(vwr_registered, vwr_valid_q == (out_valid && to_victim(out_line.op.op)))
  `DORL_ASSERT(
      port_data_registered,
      out_valid |-> ({port_code1_q, hold0_code_q} == out_code) && (port_op_q == out_line.op) && (port_poison_q == out_poison))
  `DORL_ASSERT(decide_has_line, decide |-> line_b_valid_q)
  `DORL_ASSERT(dirty_spaced, dirty |-> !(|dirty_q[0]))
  `DORL_ASSERT(corrector_aligned, (|dirty_q[3:2]) |-> cor_valid)
  `DORL_ASSERT(start_not_second, !(rd_go && rd_second_q))
  `DORL_ASSERT(hold_free_for_corrected, dirty_q[2] |-> !(syn_valid_q && !syn_word_q))
  `DORL_ASSERT(hold_written_before_read, hold_re |-> !hold_we)
  `DORL_ASSERT_KNOWN(dop_ready_known, dop_valid_i && dop_ready_o)
  `DORL_ASSERT_KNOWN(hop_ready_known, hop_valid_i && hop_ready_o)
  `DORL_ASSERT_KNOWN(sop_dop_ready_known, sop_dop_valid_i && sop_dop_ready_o)
  `DORL_ASSERT_KNOWN(drsp_valid_known, drsp_valid_o)
  `DORL_ASSERT_KNOWN(lwr_valid_known, lwr_valid_o)
  `DORL_ASSERT_KNOWN(vwr_valid_known, vwr_valid_o)
  `DORL_ASSERT_KNOWN(data_err_valid_known, data_err_valid_o)

endmodule
