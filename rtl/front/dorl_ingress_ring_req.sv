`include "dorl_assert.svh"

module dorl_ingress_ring_req
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic flit_valid_i,
    input ring_req_hdr_t flit_hdr_i,
    input logic [LineBits-1:0] flit_data_i,
    output logic crd_o,

    output logic req_valid_o,
    output line_req_t req_o,
    input logic req_ready_i,

    output logic cpl_valid_o,
    output logic [SrcW-1:0] cpl_src_o,
    output logic [TxnW-1:0] cpl_txn_o,
    output logic [SliceW-1:0] cpl_slice_o,
    input logic cpl_ready_i,

    output logic link_no_credit_o,
    output logic link_hdr_parity_o,
    output logic link_data_parity_o,

    input logic [PartW:0] part_count_i,
    input logic init_done_i
);

  localparam int unsigned CrdW = $clog2(RingFifoDepth + 1);
  localparam int unsigned FifoCountW = $clog2(RingFifoDepth + 1);
  localparam int unsigned CplDepth = 2;

  typedef enum logic [1:0] {
    EncIdle,
    EncSecond
  } enc_state_e;

  typedef struct packed {
    logic [SrcW-1:0]   src;
    logic [TxnW-1:0]   txn;
    logic [SliceW-1:0] slice;
  } cpl_t;

  logic [CrdW-1:0] crd_out_q;
  logic [CrdW-1:0] crd_owed_q;
  logic crd_q;
  logic give;
  logic take;

  logic head_valid;
  ring_req_hdr_t head_hdr;
  logic [LineBits-1:0] head_data;
  logic head_hdr_ok;
  logic head_data_ok;
  logic [FifoCountW-1:0] fifo_count;
  logic push;
  logic head_pop;
  logic pop;

  logic out_valid_q;
  line_op_e out_op_q;
  admit_e out_admit_q;
  line_addr_t out_addr_q;
  logic [PartW-1:0] out_part_q;
  logic [SrcW-1:0] out_src_q;
  logic [TxnW-1:0] out_txn_q;
  line_mask_t out_mask_q;
  logic out_poison_q;
  logic [StashTgtW-1:0] out_stash_tgt_q;
  logic [LineBits-1:0] out_data_q;
  logic [WordsPerLine-1:0][CheckBits-1:0] check_q;
  enc_state_e enc_q;
  logic out_free;
  logic out_load;
  logic taken;

  logic fifo_empty;
  logic bypass;
  logic port_hdr_ok;
  logic port_data_ok;
  ring_req_hdr_t hdr;
  logic data_ok;
  logic hdr_ok;
  logic port_refuse;
  logic head_refuse;
  logic head_carries_data;
  logic head_act;
  logic carries_data;
  logic refuse;
  logic drop;
  logic forward;
  logic release_source;
  logic act;
  line_op_e op;
  logic [WordBits-1:0] enc_data;
  logic [CodeBits-1:0] enc_code;
  logic [CheckBits-1:0] enc_check;

  logic cpl_room;
  logic cpl_push;
  cpl_t cpl_in;
  cpl_t cpl_out;
  logic [$clog2(CplDepth+1)-1:0] cpl_count;
  logic no_credit_q;
  logic hdr_parity_q;
  logic data_parity_q;
  logic unused_checks;
  logic unused_code;

  function automatic logic has_data(logic [3:0] opcode);
    return (opcode == RingWriteBack) || (opcode == RingWriteUnique) || (opcode == RingStash);
  endfunction

  function automatic logic fields_ok(logic [3:0] opcode, logic [2:0] size,
                                     logic [LineOffW-1:0] offset, logic [PartW-1:0] part,
                                     logic [PartW:0] part_count);
    logic op_known;
    logic size_ok;
    logic aligned;
    logic part_ok;
    op_known = (opcode >= RingRead) && (opcode <= RingInv);
    size_ok  = (opcode == RingRead) ? (size != 3'd7) : (size == 3'd6);
    aligned  = (offset & ~({LineOffW{1'b1}} << size)) == '0;
    part_ok  = {1'b0, part} < part_count;
    return op_known && size_ok && aligned && part_ok;
  endfunction

  // flits without a credit never enter the FIFO
  assign take = flit_valid_i && (crd_out_q != '0);

  // A flit without data that finds the FIFO empty is checked on its way in
  // and skips the FIFO, which keeps an unloaded read at one ingress cycle.
  assign bypass = take && fifo_empty && out_free && cpl_room && !has_data(flit_hdr_i.opcode);
  assign push = take && !bypass;
  assign port_hdr_ok = !(^flit_hdr_i);
  assign port_data_ok = !(^{flit_data_i, flit_hdr_i.data_parity});

  dorl_ingress_ring_fifo u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(push),
      .push_hdr_i(flit_hdr_i),
      .push_data_i(flit_data_i),
      .head_valid_o(head_valid),
      .head_hdr_o(head_hdr),
      .head_data_o(head_data),
      .head_hdr_ok_o(head_hdr_ok),
      .head_data_ok_o(head_data_ok),
      .pop_i(head_pop),
      .count_o(fifo_count),
      .empty_o(fifo_empty)
  );

  // field checks on the port flit and on the head
  assign port_refuse = port_hdr_ok && !(port_data_ok && fields_ok(
      flit_hdr_i.opcode,
      flit_hdr_i.size,
      flit_hdr_i.addr[LineOffW-1:0],
      flit_hdr_i.part,
      part_count_i
  ));
  assign head_refuse = head_hdr_ok && !(head_data_ok && fields_ok(
      head_hdr.opcode, head_hdr.size, head_hdr.addr[LineOffW-1:0], head_hdr.part, part_count_i
  ));

  assign hdr = fifo_empty ? flit_hdr_i : head_hdr;
  assign data_ok = fifo_empty ? port_data_ok : head_data_ok;
  assign hdr_ok = fifo_empty ? port_hdr_ok : head_hdr_ok;
  assign refuse = fifo_empty ? port_refuse : head_refuse;
  assign drop = !hdr_ok;
  assign forward = hdr_ok && !refuse;
  assign release_source = refuse && !hdr.allow_retry;
  assign carries_data = forward && has_data(hdr.opcode);

  always_comb begin
    unique case (hdr.opcode)
      RingWriteBack, RingWriteUnique: op = OpWrite;
      RingStash: op = OpStash;
      RingClean: op = OpClean;
      RingCleanInv: op = OpCleanInv;
      RingInv: op = OpInv;
      default: op = OpRead;
    endcase

    // a refused resend frees the reservation its grant made
    if (release_source) begin
      op = OpRelease;
    end
  end

  // The output register takes the flit only when it is free, and a refused
  // flit waits for room for its error completion, so a release and its
  // completion leave in the same cycle.
  assign out_free = (!out_valid_q || req_ready_i) && (enc_q == EncIdle);
  assign taken = out_valid_q && req_ready_i;
  assign act = bypass || head_act;
  assign out_load = act && (forward || release_source);

  // The head pop is formed from the head alone, so the port bus checks never
  // reach the head load. A write leaves the head once word 1 is encoded.
  assign head_act = head_valid && out_free && (!head_refuse || cpl_room);
  assign head_carries_data = head_hdr_ok && !head_refuse && has_data(head_hdr.opcode);
  assign head_pop = (head_act && !head_carries_data) || (enc_q == EncSecond);
  assign pop = bypass || head_pop;
  assign cpl_push = act && refuse;

  // write data encoder, word 0 as the write starts and word 1 in the next cycle
  assign enc_data = (enc_q == EncSecond) ? head_data[WordBits+:WordBits] : head_data[0+:WordBits];

  dorl_ecc_enc u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  assign enc_check   = enc_code[WordBits+:CheckBits];
  assign unused_code = ^enc_code[WordBits-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      enc_q <= EncIdle;
    end else begin
      if (enc_q == EncSecond) begin
        out_valid_q <= 1'b1;
        enc_q <= EncIdle;
      end else if (out_load) begin
        out_valid_q <= !carries_data;
        enc_q <= carries_data ? EncSecond : EncIdle;
      end else if (taken) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // line request fields
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_op_q <= op;
      out_admit_q <= hdr.allow_retry ? AdmitRetry : AdmitReserved;
      out_addr_q <= hdr.addr[AddrW-1:LineOffW];
      out_part_q <= hdr.part;
      out_src_q <= hdr.src;
      out_txn_q <= hdr.txn;
      out_poison_q <= carries_data && hdr.poison;
      out_stash_tgt_q <= (carries_data && (hdr.opcode == RingStash)) ? hdr.stash_tgt : '0;
      if (!carries_data) begin
        out_mask_q <= '0;
      end else if (hdr.opcode == RingWriteUnique) begin
        out_mask_q <= hdr.mask;
      end else begin
        out_mask_q <= '1;
      end
    end
    if (out_load && carries_data) begin
      out_data_q <= head_data;
      check_q[0] <= enc_check;
    end
    if (enc_q == EncSecond) begin
      check_q[1] <= enc_check;
    end
  end

  always_comb begin
    req_o = '0;
    req_o.op = out_op_q;
    req_o.admit = out_admit_q;
    req_o.addr = out_addr_q;
    req_o.part = out_part_q;
    req_o.mask = out_mask_q;
    req_o.poison = out_poison_q;
    req_o.stash_tgt = out_stash_tgt_q;
    req_o.src = out_src_q;
    req_o.txn = out_txn_q;
    for (int w = 0; w < WordsPerLine; w++) begin
      req_o.data[w] = {check_q[w], out_data_q[w*WordBits+:WordBits]};
    end
  end

  assign req_valid_o  = out_valid_q;

  // error completions
  assign cpl_in.src   = hdr.src;
  assign cpl_in.txn   = hdr.txn;
  assign cpl_in.slice = slice_of(hdr.addr[AddrW-1:LineOffW]);

  dorl_fifo #(
      .Depth(CplDepth),
      .T(cpl_t)
  ) u_cpl (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(cpl_push),
      .push_ready_o(cpl_room),
      .push_data_i(cpl_in),
      .pop_valid_o(cpl_valid_o),
      .pop_ready_i(cpl_ready_i),
      .pop_data_o(cpl_out),
      .count_o(cpl_count)
  );

  assign cpl_src_o = cpl_out.src;
  assign cpl_txn_o = cpl_out.txn;
  assign cpl_slice_o = cpl_out.slice;

  // credits count as held by the sender from the cycle after crd_o, so a
  // flit in the same cycle as the pulse that granted it is a link error.
  assign give = init_done_i && (crd_owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q <= 1'b0;
      crd_out_q <= '0;
      crd_owed_q <= CrdW'(RingFifoDepth);
    end else begin
      crd_q <= give;
      crd_out_q <= crd_out_q + CrdW'(crd_q) - CrdW'(take);
      crd_owed_q <= crd_owed_q - CrdW'(give) + CrdW'(pop);
    end
  end

  assign crd_o = crd_q;

  // link errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      no_credit_q   <= 1'b0;
      hdr_parity_q  <= 1'b0;
      data_parity_q <= 1'b0;
    end else begin
      no_credit_q   <= flit_valid_i && !take;
      hdr_parity_q  <= act && drop;
      data_parity_q <= act && hdr_ok && !data_ok;
    end
  end

  assign link_no_credit_o = no_credit_q;
  assign link_hdr_parity_o = hdr_parity_q;
  assign link_data_parity_o = data_parity_q;

  assign unused_checks = ^{cpl_count, hdr.size, hdr.data_parity, hdr.hdr_parity};

  `DORL_ASSERT(credits_conserved,
               32'(fifo_count) + 32'(crd_out_q) + 32'(crd_owed_q) + 32'(crd_q) == RingFifoDepth)
  `DORL_ASSERT(no_credit_before_init, !init_done_i |-> !crd_o)
  `DORL_ASSERT(req_held, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `DORL_ASSERT(cpl_not_lost, cpl_push |-> cpl_room)
  `DORL_ASSERT(refused_never_forwarded, out_load && refuse |-> op == OpRelease)
  `DORL_ASSERT(release_is_resend, out_load && op == OpRelease |-> !hdr.allow_retry)
  `DORL_ASSERT(bypass_without_data, bypass |-> !carries_data)
  `DORL_ASSERT(head_act_alone, head_act |-> !bypass && !fifo_empty)
  `DORL_ASSERT(write_stays_at_head, enc_q != EncIdle |-> head_valid && !bypass)
  `DORL_ASSERT(write_output_busy, enc_q == EncSecond |-> !out_valid_q)
  `DORL_ASSERT(no_act_while_encoding, enc_q == EncSecond |-> !act)
  `DORL_ASSERT(cpl_count_range, 32'(cpl_count) <= CplDepth)
  `DORL_ASSERT_KNOWN(flit_valid_known, flit_valid_i)
  `DORL_ASSERT(flit_hdr_known, flit_valid_i |-> !$isunknown(flit_hdr_i))

endmodule
