`include "dorl_assert.svh"

module dorl_lbuf
  import dorl_pkg::*;
#(
    localparam int unsigned WordIdxW = $clog2(WordsPerLine)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,

    input line_op_e req_op_i,
    input code_line_t req_data_i,
    input line_mask_t req_mask_i,
    input logic adm_wr_valid_i,
    input trk_id_t adm_wr_trk_i,

    input logic fbeat_valid_i,
    input trk_id_t fbeat_trk_i,
    input logic [WordIdxW-1:0] fbeat_word_i,
    input logic [WordBits-1:0] fbeat_data_i,

    input logic fevt_valid_i,
    input fill_evt_t fevt_i,

    input logic lwr_valid_i,
    input trk_id_t lwr_trk_i,
    input code_line_t lwr_data_i,

    input trk_id_t lcls_trk_i,
    output logic [WordsPerLine-1:0] lcls_part_o,
    output logic [WordsPerLine-1:0] lcls_empty_o,

    input logic lrd_valid_i,
    input trk_id_t lrd_trk_i,
    output logic lrd_ready_o,
    output code_line_t lrd_data_o,
    output line_mask_t lrd_mask_o,
    output logic [WordsPerLine-1:0] lrd_bad_o,

    input logic nrd_valid_i,
    input trk_id_t nrd_trk_i,
    output logic nrd_ready_o,
    output logic nrd_done_o,
    output code_line_t nrd_data_o,
    output line_mask_t nrd_mask_o,

    input logic lrsp_req_valid_i,
    input lbuf_rsp_req_t lrsp_req_i,
    output logic lrsp_req_ready_o,
    output logic lrsp_read_o,
    output trk_id_t lrsp_read_trk_o,

    output logic lrsp_valid_o,
    output line_rsp_t lrsp_o,
    input logic lrsp_ready_i,

    output logic [NumTrk-1:0] line_poison_o
);

  localparam int unsigned AdmW = CodeBits + WordBytes;
  localparam int unsigned RspDepth = 4;
  localparam int unsigned RspCountW = $clog2(RspDepth + 2);
  localparam int unsigned RspW = $bits(line_rsp_t);

  // which writer holds the newest copy of a word
  typedef enum logic [1:0] {
    FromAdm  = 2'd0,
    FromLwr  = 2'd1,
    FromFill = 2'd2
  } word_src_e;

  typedef enum logic [1:0] {
    RdMerge = 2'd0,
    RdLrd   = 2'd1,
    RdNrd   = 2'd2,
    RdRsp   = 2'd3
  } rd_kind_e;

  typedef struct packed {
    logic valid;
    rd_kind_e kind;
    trk_id_t trk;
    logic [WordIdxW-1:0] word;
    lbuf_rsp_req_t rsp;
  } rd_stage_t;

  typedef struct packed {
    logic valid;
    logic merge;
    logic keep;
    trk_id_t trk;
    logic [WordIdxW-1:0] word;
  } fill_stage_t;

  word_src_e [WordsPerLine-1:0] src_q[NumTrk];
  logic [WordsPerLine-1:0] mask_empty_q[NumTrk];
  logic [WordsPerLine-1:0] mask_full_q[NumTrk];
  logic [NumTrk-1:0] poison_q;
  logic fill_marked;
  logic unused_fevt;

  // read requests
  logic merge_rd;
  logic rsp_room;
  logic lrd_ready_q;
  logic lrd_take;
  logic nrd_ready_q;
  logic nrd_take;
  logic nrd_held_q;
  trk_id_t nrd_held_trk_q;
  logic nrd_want;
  trk_id_t nrd_want_trk;
  logic nrd_go;
  logic nrd_held_d;
  logic rsp_ready_q;
  logic rsp_take;
  logic rsp_held_q;
  lbuf_rsp_req_t rsp_held_req_q;
  logic rsp_want;
  lbuf_rsp_req_t rsp_want_req;
  logic rsp_go;
  logic rsp_held_d;
  logic rsp_blocks;
  logic rsp_read_q;
  trk_id_t rsp_read_trk_q;

  // read pipeline
  rd_stage_t rd_d;
  rd_stage_t rd1_q;
  rd_stage_t rd2_q;
  logic nrd_done_q;
  code_line_t line_q;
  line_mask_t line_mask_q;
  logic [WordsPerLine-1:0] line_bad_q;
  logic [WordsPerLine-1:0] rd2_adm_q;
  logic [WordsPerLine-1:0] rd2_lwr_q;
  logic [WordsPerLine-1:0] rd2_fill_q;
  logic [WordsPerLine-1:0] rd2_merge_q;

  fill_stage_t fill_d;
  fill_stage_t fill0_q;
  fill_stage_t fill1_q;
  fill_stage_t fill2_q;
  logic [WordBits-1:0] fill0_data_q;
  logic [WordBits-1:0] fill1_data_q;
  logic [WordBits-1:0] fill2_data_q;

  logic [WordsPerLine-1:0][AdmW-1:0] adm_rdata;
  code_line_t adm_data_q;
  line_mask_t adm_mask_q;
  code_line_t lwr_rdata;
  code_line_t fill_rdata;
  code_line_t line;
  line_mask_t line_mask;

  logic [WordBits-1:0] stored_data;
  logic [WordBits-1:0] fill_data;
  logic [WordBits-1:0] merged_data;
  logic [WordBytes-1:0] merge_mask;
  code_word_t merged;
  ecc_syn_t [WordsPerLine-1:0] unused_line_syn;
  logic [WordsPerLine-1:0] line_clean;
  logic stored_clean;
  logic fill_we;
  code_word_t fill_wdata;

  line_rsp_t rsp_out;
  logic rsp_line;
  logic rsp_direct;
  logic rsp_we;
  logic unused_rsp_ready;
  logic rsp_head;
  line_rsp_t rsp_head_data;
  logic [RspCountW-1:0] rsp_count;

  // the read pipeline below is built for this latency
  if (LbufRdLatency != 3) begin : gen_latency_check
    $error("dorl_lbuf supports LbufRdLatency 3 only");
  end

  // A fill beat waits one cycle in fill0_q, so the merge read that it needs is known a cycle
  // ahead. The data array's ready is registered from that, and its read is never held.
  assign merge_rd = fill0_q.merge;
  assign rsp_room = (32'(rsp_count) + 32'(rd1_q.valid && (rd1_q.kind == RdRsp))
      + 32'(rd2_q.valid && (rd2_q.kind == RdRsp))) < RspDepth;
  assign lrd_take = lrd_valid_i && lrd_ready_q;

  // The victim buffer and the tracker each go through a one-entry register whose registered empty
  // flag is the ready. A request that finds the port free is read at once and not stored.
  assign nrd_take = nrd_valid_i && nrd_ready_q;
  assign nrd_want = nrd_held_q || nrd_take;
  assign nrd_want_trk = nrd_held_q ? nrd_held_trk_q : nrd_trk_i;
  assign rsp_take = lrsp_req_valid_i && rsp_ready_q;
  assign rsp_want = rsp_held_q || rsp_take;
  assign rsp_want_req = rsp_held_q ? rsp_held_req_q : lrsp_req_i;

  // A held response request goes ahead of the data array, which is refused by its ready in the
  // cycle before, because its tracker stays allocated until the line has been read. The data
  // array is refused only for a request that had room and lost the read port. One that waits for
  // room leaves the port to the data array, so that a port whose lines wait for room does not
  // hold up the writes of the others. Room never shrinks while a request is held, so the request
  // goes within a cycle of finding room.
  assign rsp_go = rsp_want && !merge_rd && !lrd_take && rsp_room;
  assign rsp_blocks = rsp_held_d && rsp_room;
  assign nrd_go = nrd_want && !merge_rd && !lrd_take && !rsp_go;
  assign rsp_held_d = rsp_want && !rsp_go;
  assign nrd_held_d = nrd_want && !nrd_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lrd_ready_q <= 1'b0;
      nrd_ready_q <= 1'b0;
      nrd_held_q  <= 1'b0;
      rsp_ready_q <= 1'b0;
      rsp_held_q  <= 1'b0;
      rsp_read_q  <= 1'b0;
    end else begin
      lrd_ready_q <= !fill_d.merge && !rsp_blocks;
      nrd_ready_q <= !nrd_held_d;
      nrd_held_q  <= nrd_held_d;
      rsp_ready_q <= !rsp_held_d;
      rsp_held_q  <= rsp_held_d;
      rsp_read_q  <= rsp_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!nrd_held_q) begin
      nrd_held_trk_q <= nrd_trk_i;
    end
    if (!rsp_held_q) begin
      rsp_held_req_q <= lrsp_req_i;
    end
    rsp_read_trk_q <= rsp_want_req.trk;
  end

  assign lrd_ready_o = lrd_ready_q;
  assign nrd_ready_o = nrd_ready_q;
  assign lrsp_req_ready_o = rsp_ready_q;

  // The tracker is released from this report, which comes in the cycle of the RAM read, so its
  // next admission write lands after the read.
  assign lrsp_read_o = rsp_read_q;
  assign lrsp_read_trk_o = rsp_read_trk_q;

  always_comb begin
    rd_d = '0;
    rd_d.rsp = rsp_want_req;
    if (merge_rd) begin
      rd_d.valid = 1'b1;
      rd_d.kind  = RdMerge;
      rd_d.trk   = fill0_q.trk;
      rd_d.word  = fill0_q.word;
    end else if (lrd_take) begin
      rd_d.valid = 1'b1;
      rd_d.kind  = RdLrd;
      rd_d.trk   = lrd_trk_i;
    end else if (rsp_go) begin
      rd_d.valid = 1'b1;
      rd_d.kind  = RdRsp;
      rd_d.trk   = rsp_want_req.trk;
    end else if (nrd_go) begin
      rd_d.valid = 1'b1;
      rd_d.kind  = RdNrd;
      rd_d.trk   = nrd_want_trk;
    end
  end

  // the request is registered before the RAM read, so a read accepted in the cycle of a write
  // still sees the new data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd1_q <= '0;
      rd2_q <= '0;
      rd2_adm_q <= '1;
      rd2_lwr_q <= '0;
      rd2_fill_q <= '0;
      rd2_merge_q <= '0;
    end else begin
      rd1_q <= rd_d;
      rd2_q <= rd1_q;
      for (int w = 0; w < WordsPerLine; w++) begin
        rd2_adm_q[w]   <= (src_q[rd1_q.trk][w] == FromAdm);
        rd2_lwr_q[w]   <= (src_q[rd1_q.trk][w] == FromLwr);
        rd2_fill_q[w]  <= (src_q[rd1_q.trk][w] == FromFill);
        rd2_merge_q[w] <= rd1_q.valid && (rd1_q.kind == RdMerge) && (rd1_q.word == WordIdxW'(w));
      end
    end
  end

  // The request in the crossbar register is captured in every cycle and written one cycle after
  // its admission, when the tracker's registered admission arrives. An op without data leaves an
  // empty mask.
  always_ff @(posedge clk_i) begin
    adm_data_q <= req_data_i;
    adm_mask_q <= (req_op_i == OpWrite || req_op_i == OpStash) ? req_mask_i : '0;
  end

  // fill beats
  always_comb begin
    fill_d = '0;
    fill_d.valid = fbeat_valid_i;
    fill_d.merge = fbeat_valid_i && !mask_empty_q[fbeat_trk_i][fbeat_word_i] &&
        !mask_full_q[fbeat_trk_i][fbeat_word_i];
    fill_d.keep = mask_full_q[fbeat_trk_i][fbeat_word_i];
    fill_d.trk = fbeat_trk_i;
    fill_d.word = fbeat_word_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill0_q <= '0;
      fill1_q <= '0;
      fill2_q <= '0;
    end else begin
      fill0_q <= fill_d;
      fill1_q <= fill0_q;
      fill2_q <= fill1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    fill0_data_q <= fbeat_data_i;
    fill1_data_q <= fill0_data_q;
    fill2_data_q <= fill1_data_q;
  end

  // line storage, one RAM per word and writer
  for (genvar w = 0; w < WordsPerLine; w++) begin : gen_word
    dorl_ram_1r1w #(
        .Depth(NumTrk),
        .Width(AdmW),
        .Kind (4)
    ) u_adm (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(adm_wr_valid_i),
        .waddr_i(adm_wr_trk_i),
        .wdata_i({adm_mask_q[w*WordBytes+:WordBytes], adm_data_q[w]}),
        .re_i(rd1_q.valid),
        .raddr_i(rd1_q.trk),
        .rdata_o(adm_rdata[w])
    );

    dorl_ram_1r1w #(
        .Depth(NumTrk),
        .Width(CodeBits),
        .Kind (4)
    ) u_lwr (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(lwr_valid_i),
        .waddr_i(lwr_trk_i),
        .wdata_i(lwr_data_i[w]),
        .re_i(rd1_q.valid),
        .raddr_i(rd1_q.trk),
        .rdata_o(lwr_rdata[w])
    );

    dorl_ram_1r1w #(
        .Depth(NumTrk),
        .Width(CodeBits),
        .Kind (4)
    ) u_fill (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(fill_we && (fill2_q.word == WordIdxW'(w))),
        .waddr_i(fill2_q.trk),
        .wdata_i(fill_wdata),
        .re_i(rd1_q.valid),
        .raddr_i(rd1_q.trk),
        .rdata_o(fill_rdata[w])
    );

    // the copy is chosen by registered one-hot selects, so each bit is one AND-OR
    assign line[w] = ({CodeBits{rd2_adm_q[w]}} & adm_rdata[w][CodeBits-1:0])
        | ({CodeBits{rd2_lwr_q[w]}} & lwr_rdata[w]) | ({CodeBits{rd2_fill_q[w]}} & fill_rdata[w]);

    // a filled word is whole, whatever bytes the request wrote into it
    assign line_mask[w*WordBytes+:WordBytes] = adm_rdata[w][AdmW-1:CodeBits]
        | {WordBytes{!rd2_adm_q[w]}};
  end

  // word classes for the data array's write engine
  for (genvar w = 0; w < WordsPerLine; w++) begin : gen_cls
    logic from_adm;

    assign from_adm = (src_q[lcls_trk_i][w] == FromAdm);
    assign lcls_empty_o[w] = from_adm && mask_empty_q[lcls_trk_i][w];
    assign lcls_part_o[w] = from_adm && !mask_empty_q[lcls_trk_i][w] && !mask_full_q[lcls_trk_i][w];
  end

  // Lines toward the data array and the victim buffer leave a register, with the check of each
  // word beside them.
  always_ff @(posedge clk_i) begin
    line_q      <= line;
    line_mask_q <= line_mask;
    line_bad_q  <= ~line_clean;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nrd_done_q <= 1'b0;
    end else begin
      nrd_done_q <= rd2_q.valid && (rd2_q.kind == RdNrd);
    end
  end

  assign lrd_data_o = line_q;
  assign lrd_mask_o = line_mask_q;
  assign lrd_bad_o  = line_bad_q;
  assign nrd_done_o = nrd_done_q;
  assign nrd_data_o = line_q;
  assign nrd_mask_o = line_mask_q;

  // every fill word is encoded here, a partial one after the merge with the request bytes
  always_comb begin
    stored_data = '0;
    merge_mask  = '0;
    for (int w = 0; w < WordsPerLine; w++) begin
      stored_data |= {WordBits{rd2_merge_q[w]}} & adm_rdata[w][WordBits-1:0];
      merge_mask |= {WordBytes{rd2_merge_q[w]}} & adm_rdata[w][AdmW-1:CodeBits];
    end
  end

  assign fill_data = fill2_data_q;

  always_comb begin
    for (int b = 0; b < WordBytes; b++) begin
      merged_data[b*8+:8] = merge_mask[b] ? stored_data[b*8+:8] : fill_data[b*8+:8];
    end
  end

  dorl_ecc_enc u_enc (
      .data_i(merged_data),
      .code_o(merged)
  );

  for (genvar w = 0; w < WordsPerLine; w++) begin : gen_chk
    dorl_ecc_syn u_syn (
        .code_i(line[w]),
        .syn_o (unused_line_syn[w]),
        .zero_o(line_clean[w])
    );
  end

  assign stored_clean = line_clean[rd2_q.word];

  assign fill_we = fill2_q.valid && !fill2_q.keep;
  assign fill_wdata = merged;

  assign fill_marked = fevt_valid_i && (fevt_i.status == FillMarked);
  assign unused_fevt = fevt_i.dec_err;

  // word sources, mask classes and merge poison
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int t = 0; t < NumTrk; t++) begin
        src_q[t] <= {WordsPerLine{FromAdm}};
        mask_empty_q[t] <= '1;
        mask_full_q[t] <= '0;
      end
      poison_q <= '0;
    end else begin
      if (fill_we) begin
        src_q[fill2_q.trk][fill2_q.word] <= FromFill;
      end
      if (fill_we && fill2_q.merge && !stored_clean) begin
        poison_q[fill2_q.trk] <= 1'b1;
      end

      // A marked line is installed without a fill, so its words are classed whole and written
      // from the request copy, because a read-modify-write would merge them over the words that
      // another line left in the way.
      if (fill_marked) begin
        mask_empty_q[fevt_i.trk] <= '0;
        mask_full_q[fevt_i.trk]  <= '1;
      end

      if (lwr_valid_i) begin
        src_q[lwr_trk_i] <= {WordsPerLine{FromLwr}};
      end
      if (adm_wr_valid_i) begin
        src_q[adm_wr_trk_i] <= {WordsPerLine{FromAdm}};
        poison_q[adm_wr_trk_i] <= 1'b0;
        for (int w = 0; w < WordsPerLine; w++) begin
          mask_empty_q[adm_wr_trk_i][w] <= (adm_mask_q[w*WordBytes+:WordBytes] == '0);
          mask_full_q[adm_wr_trk_i][w]  <= (adm_mask_q[w*WordBytes+:WordBytes] == '1);
        end
      end
    end
  end

  assign line_poison_o = poison_q;

  // A response line that the response queue does not take at once waits in a RAM queue,
  // because the tracker is released once its line has been read and the line may be overwritten
  // before the response queue takes it.
  always_comb begin
    rsp_out = '0;
    rsp_out.kind = RspData;
    rsp_out.status = StsOk;
    rsp_out.poison = rd2_q.rsp.poison || poison_q[rd2_q.trk];
    rsp_out.data = line;
    rsp_out.port = rd2_q.rsp.port;
    rsp_out.src = rd2_q.rsp.src;
    rsp_out.txn = rd2_q.rsp.txn;
    rsp_out.slice = slice_id_i;
  end

  assign rsp_line = rd2_q.valid && (rd2_q.kind == RdRsp);
  assign rsp_direct = rsp_line && (rsp_count == '0);
  assign rsp_we = rsp_line && !(rsp_direct && lrsp_ready_i);

  dorl_ram_queue #(
      .Depth(RspDepth),
      .T(line_rsp_t),
      .Kind(4)
  ) u_rsp_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(rsp_we),
      .push_ready_o(unused_rsp_ready),
      .push_data_i(rsp_out),
      .pop_valid_o(rsp_head),
      .pop_ready_i(lrsp_ready_i),
      .pop_data_o(rsp_head_data),
      .count_o(rsp_count)
  );

  // A line is offered straight from the read pipeline when nothing waits, and is withdrawn into
  // the queue when it is not taken.
  assign lrsp_valid_o = rsp_head || rsp_direct;
  assign lrsp_o = line_rsp_t'(({RspW{rsp_head}} & rsp_head_data) | ({RspW{rsp_direct}} & rsp_out));

  `DORL_ASSERT_KNOWN(adm_wr_valid_known, adm_wr_valid_i)
  `DORL_ASSERT_KNOWN(fbeat_valid_known, fbeat_valid_i)
  `DORL_ASSERT_KNOWN(fevt_valid_known, fevt_valid_i)
  `DORL_ASSERT_KNOWN(lwr_valid_known, lwr_valid_i)
  `DORL_ASSERT_KNOWN(lrd_valid_known, lrd_valid_i)
  `DORL_ASSERT_KNOWN(nrd_valid_known, nrd_valid_i)
  `DORL_ASSERT_KNOWN(lrsp_req_valid_known, lrsp_req_valid_i)
  `DORL_ASSERT_KNOWN(lrsp_ready_known, lrsp_ready_i)
  `DORL_ASSERT(adm_trk_in_range, adm_wr_valid_i |-> (32'(adm_wr_trk_i) < NumTrk))
  `DORL_ASSERT(fbeat_trk_in_range, fbeat_valid_i |-> (32'(fbeat_trk_i) < NumTrk))
  `DORL_ASSERT(fevt_trk_in_range, fevt_valid_i |-> (32'(fevt_i.trk) < NumTrk))
  `DORL_ASSERT(lwr_trk_in_range, lwr_valid_i |-> (32'(lwr_trk_i) < NumTrk))
  `DORL_ASSERT(rd_trk_in_range, rd_d.valid |-> (32'(rd_d.trk) < NumTrk))
  `DORL_ASSERT(lcls_trk_in_range, 32'(lcls_trk_i) < NumTrk)
  `DORL_ASSERT(nrd_held, nrd_valid_i && !nrd_ready_o |=> nrd_valid_i && $stable(nrd_trk_i))
  `DORL_ASSERT(lrd_read_at_once, lrd_take |-> rd_d.valid && (rd_d.kind == RdLrd))
  `DORL_ASSERT(
      rsp_line_kept,
      adm_wr_valid_i |-> !(rsp_held_q && (rsp_held_req_q.trk == adm_wr_trk_i)) && !(rd1_q.valid && (rd1_q.kind == RdRsp) && (rd1_q.trk == adm_wr_trk_i)))
  `DORL_ASSERT(lrsp_read_with_rd1,
               rsp_read_q |-> rd1_q.valid && (rd1_q.kind == RdRsp) && (rd1_q.trk == rsp_read_trk_q))
  `DORL_ASSERT(lrsp_req_kept, lrsp_req_valid_i && !lrsp_req_ready_o |=> lrsp_req_valid_i)
  `DORL_ASSERT(rsp_room_kept, rsp_held_q && $past(rsp_room) |-> rsp_room)
  `DORL_ASSERT(rsp_held_served, rsp_held_q && $past(rsp_blocks) && !merge_rd |-> rsp_go)
  `DORL_ASSERT(lrsp_req_stable, lrsp_req_valid_i && !lrsp_req_ready_o |=> $stable(lrsp_req_i))
  `DORL_ASSERT(lrsp_head_held, rsp_head && !lrsp_ready_i |=> rsp_head && $stable(lrsp_o))
  `DORL_ASSERT(lrsp_one_source, !(rsp_head && rsp_direct))
  `DORL_ASSERT(rsp_no_overflow, 32'(rsp_count) <= RspDepth)
  `DORL_ASSERT(one_writer_per_trk, !(adm_wr_valid_i && lwr_valid_i && (adm_wr_trk_i == lwr_trk_i)))
  `DORL_ASSERT(fill_not_under_adm, !(adm_wr_valid_i && fill_we && (adm_wr_trk_i == fill2_q.trk)))

  // nothing reads or fills a line in the cycle its request copy is written
  `DORL_ASSERT(
      adm_write_unread,
      adm_wr_valid_i |-> !(rd_d.valid && rd_d.trk == adm_wr_trk_i) && !(rd1_q.valid && rd1_q.trk == adm_wr_trk_i) && !(nrd_held_q && nrd_held_trk_q == adm_wr_trk_i))
  `DORL_ASSERT(
      adm_write_unfilled,
      adm_wr_valid_i |-> !(fill_d.valid && fill_d.trk == adm_wr_trk_i) && !(fill0_q.valid && fill0_q.trk == adm_wr_trk_i) && !(fill1_q.valid && fill1_q.trk == adm_wr_trk_i))
  `DORL_ASSERT(fill_not_under_lwr, !(lwr_valid_i && fill_we && (lwr_trk_i == fill2_q.trk)))
  `DORL_ASSERT(merge_aligned, fill2_q.merge |-> rd2_q.valid && (rd2_q.kind == RdMerge))
  `DORL_ASSERT(merge_same_word,
               fill2_q.merge |-> (rd2_q.trk == fill2_q.trk) && (rd2_q.word == fill2_q.word))
  `DORL_ASSERT(merge_on_request_data, fill2_q.merge |-> rd2_adm_q[fill2_q.word])
  `DORL_ASSERT(merge_select, (|rd2_merge_q) == fill2_q.merge)
  `DORL_ASSERT(one_copy_per_word, (rd2_adm_q ^ rd2_lwr_q ^ rd2_fill_q) == '1)
  `DORL_ASSERT(mark_not_under_adm, !(adm_wr_valid_i && fill_marked && (adm_wr_trk_i == fevt_i.trk)))

`ifdef DORL_ASSERT_ON
  // trackers whose line was marked, until their next admission
  logic [NumTrk-1:0] marked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked_q <= '0;
    end else begin
      if (fill_marked) begin
        marked_q[fevt_i.trk] <= 1'b1;
      end
      if (adm_wr_valid_i) begin
        marked_q[adm_wr_trk_i] <= 1'b0;
      end
    end
  end

  // the whole classes of a marked line hold only while no fill beat comes for it
  `DORL_ASSERT(no_beat_when_marked, fbeat_valid_i |-> !marked_q[fbeat_trk_i])
`endif

endmodule
