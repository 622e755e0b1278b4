`include "dorl_assert.svh"

module dorl_data
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,

    input logic dop_valid_i,
    input data_op_t dop_i,
    output logic dop_ready_o,
    output logic devt_valid_o,
    output data_evt_t devt_o,

    output logic drsp_valid_o,
    output line_rsp_t drsp_o,

    output logic lrd_valid_o,
    output trk_id_t lrd_trk_o,
    input logic lrd_ready_i,
    input code_line_t lrd_data_i,
    input line_mask_t lrd_mask_i,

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
  localparam int unsigned WbDepth = 4;
  localparam int unsigned WbIdxW = $clog2(WbDepth);
  localparam int unsigned InflightMax = 16;
  localparam int unsigned InflightW = $clog2(InflightMax + 1);
  localparam int unsigned ErrDepth = 4;
  localparam int unsigned ErrCredW = $clog2(ErrDepth + 1);
  localparam int unsigned SynW = $bits(ecc_syn_t);
  localparam int unsigned CorMetaW = SynW + 1;
  localparam int unsigned CorDepth = EccCorLatency;
  localparam int unsigned NumStages = 3 + CorDepth;

  // op carried along the read pipeline, DoWrLbuf marks a read-modify-write read
  typedef struct packed {
    data_op_t op;
    logic [WbIdxW-1:0] wb_idx;
    logic [WordsPerLine-1:0] used;
  } rd_meta_t;

  typedef struct packed {
    trk_id_t trk;
    logic [SetW-1:0] set;
    logic [WayW-1:0] way;
    logic [WordsPerLine-1:0] we;
    ecc_status_e status;
  } wback_t;

  typedef struct packed {
    err_evt_t   evt;
    line_addr_t addr;
  } err_rec_t;

  function automatic ecc_status_e worse(ecc_status_e a, ecc_status_e b);
    return (a > b) ? a : b;
  endfunction

  // write buffer
  logic wb_full;
  logic wb_hit;
  logic rmw_valid;
  logic [WbIdxW-1:0] rmw_idx;
  logic [SetW-1:0] rmw_set;
  logic [WayW-1:0] rmw_way;
  line_addr_t rmw_addr;
  logic [WordsPerLine-1:0] rmw_words;
  logic merge_valid;
  logic head_valid;
  trk_id_t head_trk;
  logic [SetW-1:0] head_set;
  logic [WayW-1:0] head_way;
  logic [WordsPerLine-1:0] head_we;
  code_line_t head_code;
  ecc_status_e head_status;

  // ports of the array
  logic wback_valid_q;
  wback_t wback_q;
  code_line_t wback_code_q;
  logic [NumStages-1:0] stage_valid;
  logic [NumStages-1:0] stage_demand;
  data_op_e stage_op[NumStages];
  logic [SetW-1:0] stage_set[NumStages];
  logic [WayW-1:0] stage_way[NumStages];
  logic head_hazard;
  logic head_go;
  logic wr_go;
  logic [SetW-1:0] wr_set;
  logic [WayW-1:0] wr_way;
  logic [WordsPerLine-1:0] wr_we;
  code_line_t wr_code;
  logic [BankAddrW-1:0] wr_addr;
  logic [NumPairs-1:0] wr_pair_busy;
  logic [WordsPerLine-1:0] err_room;
  logic rd_slot;
  logic rmw_go;
  logic dop_is_rd;
  logic room;
  logic wback_hit;
  logic cor_hit;
  logic dop_take;
  logic rd_go;
  rd_meta_t rd_meta;
  logic [BankAddrW-1:0] rd_addr;
  logic [InflightW-1:0] inflight_q;

  // read pipeline
  code_word_t bank_rdata[NumPairs][WordsPerLine];
  logic rp1_valid_q;
  logic rp2_valid_q;
  logic rp3_valid_q;
  rd_meta_t rp1_q;
  rd_meta_t rp2_q;
  rd_meta_t rp3_q;
  code_line_t code2;
  ecc_syn_t syn2[WordsPerLine];
  logic [WordsPerLine-1:0] zero2;
  logic [WordsPerLine-1:0] dirty2;
  code_line_t code3_q;
  ecc_syn_t syn3_q[WordsPerLine];
  logic [WordsPerLine-1:0] dirty3_q;
  logic to_cor;
  logic clean_out;
  logic cor_block_q;
  logic [CorDepth-1:0] sh_valid_q;
  rd_meta_t sh_q[CorDepth];
  logic [WordsPerLine-1:0] cor_valid;
  code_line_t cor_code;
  ecc_status_e cor_status[WordsPerLine];
  logic [CorMetaW-1:0] cor_meta[WordsPerLine];
  logic [WordsPerLine-1:0] cor_dirty;
  ecc_syn_t cor_syn[WordsPerLine];
  logic cor_out;

  // output stage
  logic out_valid;
  rd_meta_t out_meta;
  code_line_t out_code;
  ecc_status_e out_status[WordsPerLine];
  logic [WordsPerLine-1:0] out_err;
  logic [WordsPerLine-1:0] out_fixed;
  ecc_status_e out_worst;
  logic out_demand;
  logic out_wback;
  logic out_poison;

  // events
  logic rd_done;
  data_evt_t rd_done_evt;
  data_evt_t wr_done_evt;
  logic [1:0] devt_req;
  logic [1:0] devt_gnt;
  logic devt_sel;
  data_evt_t devt_head[2];
  logic [1:0] devt_fifo_ready;
  logic [InflightW-1:0] rd_done_count_unused;
  logic [InflightW-1:0] wr_done_count_unused;
  logic [ErrCredW-1:0] err_cred_q[WordsPerLine];
  logic [WordsPerLine-1:0] err_fifo_ready;
  logic [WordsPerLine-1:0] err_req;
  logic [WordsPerLine-1:0] err_gnt;
  logic [$clog2(WordsPerLine)-1:0] err_sel;
  err_rec_t err_head[WordsPerLine];
  err_rec_t err_rec[WordsPerLine];
  logic unused_checks;

  dorl_data_wbuf #(
      .Depth(WbDepth)
  ) u_wbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_i(dop_take && !dop_is_rd),
      .alloc_trk_i(dop_i.trk),
      .alloc_set_i(dop_i.set),
      .alloc_way_i(dop_i.way),
      .alloc_addr_i(dop_i.addr),
      .full_o(wb_full),
      .chk_set_i(dop_i.set),
      .chk_way_i(dop_i.way),
      .chk_hit_o(wb_hit),
      .lrd_valid_o(lrd_valid_o),
      .lrd_trk_o(lrd_trk_o),
      .lrd_ready_i(lrd_ready_i),
      .lrd_data_i(lrd_data_i),
      .lrd_mask_i(lrd_mask_i),
      .rmw_valid_o(rmw_valid),
      .rmw_idx_o(rmw_idx),
      .rmw_set_o(rmw_set),
      .rmw_way_o(rmw_way),
      .rmw_addr_o(rmw_addr),
      .rmw_words_o(rmw_words),
      .rmw_go_i(rmw_go),
      .merge_valid_i(merge_valid),
      .merge_idx_i(out_meta.wb_idx),
      .merge_code_i(out_code),
      .merge_status_i(out_worst),
      .head_valid_o(head_valid),
      .head_trk_o(head_trk),
      .head_set_o(head_set),
      .head_way_o(head_way),
      .head_we_o(head_we),
      .head_code_o(head_code),
      .head_status_o(head_status),
      .head_go_i(head_go)
  );

  // demand reads in flight, each may still write a corrected word back
  always_comb begin
    stage_op[0]  = rp1_q.op.op;
    stage_set[0] = rp1_q.op.set;
    stage_way[0] = rp1_q.op.way;
    stage_op[1]  = rp2_q.op.op;
    stage_set[1] = rp2_q.op.set;
    stage_way[1] = rp2_q.op.way;
    stage_op[2]  = rp3_q.op.op;
    stage_set[2] = rp3_q.op.set;
    stage_way[2] = rp3_q.op.way;
    for (int s = 0; s < CorDepth; s++) begin
      stage_op[3+s]  = sh_q[s].op.op;
      stage_set[3+s] = sh_q[s].op.set;
      stage_way[3+s] = sh_q[s].op.way;
    end
  end

  for (genvar s = 0; s < NumStages; s++) begin : g_stage
    assign stage_demand[s] = stage_valid[s] && (stage_op[s] == DoRdRsp || stage_op[s] == DoRdLbuf);
  end

  assign stage_valid = {sh_valid_q, rp3_valid_q, rp2_valid_q, rp1_valid_q};

  // write port, a corrected write-back always goes first
  always_comb begin
    head_hazard = wback_valid_q && wback_q.set == head_set && wback_q.way == head_way;
    for (int s = 0; s < NumStages; s++) begin
      if (stage_demand[s] && stage_set[s] == head_set && stage_way[s] == head_way) begin
        head_hazard = 1'b1;
      end
    end
  end

  assign head_go = !wback_valid_q && head_valid && !head_hazard;
  assign wr_go   = wback_valid_q || head_go;
  assign wr_set  = wback_valid_q ? wback_q.set : head_set;
  assign wr_way  = wback_valid_q ? wback_q.way : head_way;
  assign wr_we   = wback_valid_q ? wback_q.we : head_we;
  assign wr_code = wback_valid_q ? wback_code_q : head_code;
  assign wr_addr = {wr_set[SetW-1:1], wr_way};

  for (genvar p = 0; p < NumPairs; p++) begin : g_wr_pair
    assign wr_pair_busy[p] = wr_go && (wr_set[0] == 1'(p)) && |wr_we;
  end

  // read port, read-modify-write reads go first
  assign rd_slot = !cor_block_q && &err_room;
  assign rmw_go = rmw_valid && rd_slot && !wr_pair_busy[rmw_set[0]];

  assign dop_is_rd = (dop_i.op != DoWrLbuf);
  assign room = (inflight_q != InflightW'(InflightMax));
  assign wback_hit = wback_valid_q && wback_q.set == dop_i.set && wback_q.way == dop_i.way;

  // a line with a correction on its way is not read again until it is written back
  always_comb begin
    cor_hit = 1'b0;
    for (int s = 3; s < NumStages; s++) begin
      if (stage_demand[s] && stage_set[s] == dop_i.set && stage_way[s] == dop_i.way) begin
        cor_hit = 1'b1;
      end
    end
  end

  always_comb begin
    if (dop_is_rd) begin
      dop_ready_o = rd_slot && !rmw_go && !wr_pair_busy[dop_i.set[0]] && !wb_hit && !wback_hit &&
          !cor_hit && room;
    end else begin
      dop_ready_o = !wb_full && room;
    end
  end

  assign dop_take = dop_valid_i && dop_ready_o;
  assign rd_go = rmw_go || (dop_take && dop_is_rd);

  always_comb begin
    rd_meta = '0;
    if (rmw_go) begin
      rd_meta.op.op = DoWrLbuf;
      rd_meta.op.set = rmw_set;
      rd_meta.op.way = rmw_way;
      rd_meta.op.addr = rmw_addr;
      rd_meta.wb_idx = rmw_idx;
      rd_meta.used = rmw_words;
    end else begin
      rd_meta.op   = dop_i;
      rd_meta.used = '1;
    end
  end

  assign rd_addr = {rd_meta.op.set[SetW-1:1], rd_meta.op.way};

  // banks, set[0] picks the pair
  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    for (genvar w = 0; w < WordsPerLine; w++) begin : g_word
      logic rd_req;
      logic wr_req;

      assign rd_req = rd_go && (rd_meta.op.set[0] == 1'(p));
      assign wr_req = wr_pair_busy[p] && wr_we[w];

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
          .wdata_i(wr_code[w]),
          .rdata_o(bank_rdata[p][w])
      );

      `DORL_ASSERT(bank_one_access, !(rd_req && wr_req))
    end
  end

  // pipeline control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rp1_valid_q <= 1'b0;
      rp2_valid_q <= 1'b0;
      rp3_valid_q <= 1'b0;
      rp1_q <= '0;
      rp2_q <= '0;
      rp3_q <= '0;
      dirty3_q <= '0;
      cor_block_q <= 1'b0;
      sh_valid_q <= '0;
      for (int s = 0; s < CorDepth; s++) begin
        sh_q[s] <= '0;
      end
    end else begin
      rp1_valid_q <= rd_go;
      rp1_q <= rd_meta;
      rp2_valid_q <= rp1_valid_q;
      rp2_q <= rp1_q;
      rp3_valid_q <= rp2_valid_q;
      rp3_q <= rp2_q;
      dirty3_q <= rp2_valid_q ? dirty2 : '0;
      cor_block_q <= to_cor;
      sh_valid_q[0] <= to_cor;
      sh_q[0] <= rp3_q;
      for (int s = 1; s < CorDepth; s++) begin
        sh_valid_q[s] <= sh_valid_q[s-1];
        sh_q[s] <= sh_q[s-1];
      end
    end
  end

  // syndrome after the array
  for (genvar w = 0; w < WordsPerLine; w++) begin : g_syn
    assign code2[w] = bank_rdata[rp2_q.op.set[0]][w];

    dorl_ecc_syn u_syn (
        .code_i(code2[w]),
        .syn_o (syn2[w]),
        .zero_o(zero2[w])
    );

    assign dirty2[w] = rp2_q.used[w] && !zero2[w];
  end

  always_ff @(posedge clk_i) begin
    code3_q <= code2;
    syn3_q  <= syn2;
  end

  // a nonzero syndrome replays the line through the correctors
  assign to_cor = rp3_valid_q && |dirty3_q;
  assign clean_out = rp3_valid_q && !(|dirty3_q);

  for (genvar w = 0; w < WordsPerLine; w++) begin : g_cor
    dorl_ecc_cor #(
        .MetaWidth(CorMetaW)
    ) u_cor (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .valid_i(to_cor),
        .code_i(code3_q[w]),
        .syn_i(dirty3_q[w] ? syn3_q[w] : '0),
        .meta_i({dirty3_q[w], syn3_q[w]}),
        .valid_o(cor_valid[w]),
        .code_o(cor_code[w]),
        .status_o(cor_status[w]),
        .meta_o(cor_meta[w])
    );

    assign cor_dirty[w] = cor_meta[w][SynW];
    assign cor_syn[w]   = cor_meta[w][SynW-1:0];
  end

  assign cor_out   = &cor_valid;

  // output stage, clean at the syndrome register or corrected four cycles later
  assign out_valid = clean_out || cor_out;
  assign out_meta  = cor_out ? sh_q[CorDepth-1] : rp3_q;

  always_comb begin
    out_worst = EccClean;
    for (int w = 0; w < WordsPerLine; w++) begin
      out_code[w] = cor_out ? cor_code[w] : code3_q[w];
      out_status[w] = (cor_out && cor_dirty[w]) ? cor_status[w] : EccClean;
      out_err[w] = cor_out && cor_dirty[w] && (cor_status[w] != EccClean);
      out_fixed[w] = (out_status[w] == EccCorrected);
      out_worst = worse(out_worst, out_status[w]);
    end
  end

  assign out_demand = (out_meta.op.op == DoRdRsp) || (out_meta.op.op == DoRdLbuf);
  assign out_wback = out_valid && out_demand && |out_fixed;
  assign out_poison = out_meta.op.poison || (out_worst == EccUncorrectable);

  assign drsp_valid_o = out_valid && (out_meta.op.op == DoRdRsp);
  assign drsp_o = '{
          kind: RspData,
          status: StsOk,
          poison: out_poison,
          data: out_code,
          port: out_meta.op.port,
          src: out_meta.op.src,
          txn: out_meta.op.txn,
          slice: slice_id_i
      };

  assign lwr_valid_o = out_valid && (out_meta.op.op == DoRdLbuf);
  assign lwr_trk_o = out_meta.op.trk;
  assign lwr_data_o = out_code;

  assign vwr_valid_o = out_valid && (out_meta.op.op == DoRdVictim);
  assign vwr_o = '{
          addr: out_meta.op.addr,
          part: out_meta.op.part,
          data: out_code,
          poison: out_poison
      };

  assign merge_valid = out_valid && (out_meta.op.op == DoWrLbuf);

  // corrected words go back to the array in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wback_valid_q <= 1'b0;
      wback_q <= '0;
    end else begin
      wback_valid_q <= out_wback;
      if (out_wback) begin
        wback_q <= '{
            trk: out_meta.op.trk,
            set: out_meta.op.set,
            way: out_meta.op.way,
            we: out_fixed,
            status: out_worst
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_wback) begin
      wback_code_q <= out_code;
    end
  end

  // completions, reads at the output stage and writes at the array
  assign rd_done = out_valid && out_meta.op.op != DoWrLbuf && !out_wback;
  assign rd_done_evt = '{trk: out_meta.op.trk, status: out_worst};
  assign wr_done_evt = wback_valid_q ?
      '{trk: wback_q.trk, status: wback_q.status} :
      '{trk: head_trk, status: head_status};

  dorl_fifo #(
      .Depth(InflightMax),
      .T(data_evt_t)
  ) u_rd_done (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(rd_done),
      .push_ready_o(devt_fifo_ready[0]),
      .push_data_i(rd_done_evt),
      .pop_valid_o(devt_req[0]),
      .pop_ready_i(devt_gnt[0]),
      .pop_data_o(devt_head[0]),
      .count_o(rd_done_count_unused)
  );

  dorl_fifo #(
      .Depth(InflightMax),
      .T(data_evt_t)
  ) u_wr_done (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(wr_go),
      .push_ready_o(devt_fifo_ready[1]),
      .push_data_i(wr_done_evt),
      .pop_valid_o(devt_req[1]),
      .pop_ready_i(devt_gnt[1]),
      .pop_data_o(devt_head[1]),
      .count_o(wr_done_count_unused)
  );

  dorl_rr_arb #(
      .N(2)
  ) u_devt_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(devt_req),
      .advance_i(1'b1),
      .gnt_o(devt_gnt),
      .idx_o(devt_sel),
      .valid_o(devt_valid_o)
  );

  assign devt_o = devt_head[devt_sel];

  // ops accepted and not yet reported, which bounds both completion queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(dop_take) - InflightW'(devt_valid_o);
    end
  end

  // error events, one queue per word with slots reserved at the read port
  for (genvar w = 0; w < WordsPerLine; w++) begin : g_err
    logic pop;
    logic [ErrCredW-1:0] count_unused;

    assign err_rec[w] = '{
            evt: '{
                cls: (cor_status[w] == EccUncorrectable) ? ErrDataUe : ErrDataCe,
                set: out_meta.op.set,
                way: out_meta.op.way,
                word: 1'(w),
                syn: cor_syn[w]
            },
            addr: out_meta.op.addr
        };

    dorl_fifo #(
        .Depth(ErrDepth),
        .T(err_rec_t)
    ) u_err_fifo (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_valid_i(out_err[w]),
        .push_ready_o(err_fifo_ready[w]),
        .push_data_i(err_rec[w]),
        .pop_valid_o(err_req[w]),
        .pop_ready_i(err_gnt[w]),
        .pop_data_o(err_head[w]),
        .count_o(count_unused)
    );

    assign pop = err_req[w] && err_gnt[w];
    assign err_room[w] = (err_cred_q[w] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_cred_q[w] <= ErrCredW'(ErrDepth);
      end else begin
        err_cred_q[w] <= err_cred_q[w] - ErrCredW'(rd_go) +
            ErrCredW'(rp3_valid_q && !dirty3_q[w]) +
            ErrCredW'(cor_out && cor_dirty[w] && !out_err[w]) + ErrCredW'(pop);
      end
    end

    `DORL_ASSERT(err_no_overflow, out_err[w] |-> err_fifo_ready[w])
    `DORL_ASSERT(err_cred_range, err_cred_q[w] <= ErrCredW'(ErrDepth))
    `DORL_ASSERT(cor_aligned, cor_valid[w] == sh_valid_q[CorDepth-1])
    `DORL_ASSERT(clean_word_stays_clean, cor_out && !cor_dirty[w] |-> cor_status[w] == EccClean)
  end

  dorl_rr_arb #(
      .N(WordsPerLine)
  ) u_err_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(err_req),
      .advance_i(1'b1),
      .gnt_o(err_gnt),
      .idx_o(err_sel),
      .valid_o(data_err_valid_o)
  );

  assign data_err_o = err_head[err_sel].evt;
  assign data_err_addr_o = err_head[err_sel].addr;

  // read only by assertions
  assign unused_checks = ^{devt_fifo_ready, err_fifo_ready, out_meta.used};

  `DORL_ASSERT(dop_held, dop_valid_i && !dop_ready_o |=> dop_valid_i && $stable(dop_i))
  `DORL_ASSERT(one_output, !(clean_out && cor_out))
  `DORL_ASSERT(victim_before_event, vwr_valid_o |-> rd_done && devt_fifo_ready[0])
  `DORL_ASSERT(pairs_differ, !(rd_go && wr_pair_busy[rd_meta.op.set[0]]))
  `DORL_ASSERT(inflight_range, inflight_q <= InflightW'(InflightMax))
  `DORL_ASSERT(rd_done_room, rd_done |-> devt_fifo_ready[0])
  `DORL_ASSERT(wr_done_room, wr_go |-> devt_fifo_ready[1])
  `DORL_ASSERT(no_read_past_write, dop_take && dop_is_rd |-> !wb_hit && !wback_hit)
  `DORL_ASSERT(wback_written, wback_valid_q |-> wr_go && wr_pair_busy[wback_q.set[0]])
  `DORL_ASSERT(corrected_latency, to_cor |-> ##CorDepth cor_out)
  `DORL_ASSERT_KNOWN(dop_ready_known, dop_valid_i && dop_ready_o)
  `DORL_ASSERT_KNOWN(devt_valid_known, devt_valid_o)
  `DORL_ASSERT_KNOWN(drsp_valid_known, drsp_valid_o)
  `DORL_ASSERT_KNOWN(lwr_valid_known, lwr_valid_o)
  `DORL_ASSERT_KNOWN(vwr_valid_known, vwr_valid_o)
  `DORL_ASSERT_KNOWN(data_err_valid_known, data_err_valid_o)

endmodule
