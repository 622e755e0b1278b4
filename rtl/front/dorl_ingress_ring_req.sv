`include "dorl_assert.svh"

module dorl_ingress_ring_req
  import dorl_pkg::*;
#(
    parameter int unsigned PortId = 0
) (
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

    output logic enc_want_o,
    input logic enc_grant_i,
    output logic [LineBits-1:0] enc_line_o,
    input logic [CheckBits-1:0] enc_check_i,

    output logic link_no_credit_o,
    output logic link_hdr_parity_o,
    output logic link_data_parity_o,

    input logic [PartW:0] part_count_i,
    input logic init_done_i
);

  localparam int unsigned CrdW = $clog2(RingFifoDepth + 1);
  localparam int unsigned FifoCountW = $clog2(RingFifoDepth + 2);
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
  logic ready_to_act;
  logic port_data_ok;
  ring_req_hdr_t hdr;
  logic data_ok;
  logic hdr_ok;
  logic op_known;
  logic size_ok;
  logic aligned;
  logic part_ok;
  logic carries_data;
  logic refuse;
  logic drop;
  logic forward;
  logic release_source;
  logic act;
  logic act_pop;
  line_op_e op;
  logic write_ready;

  logic cpl_room;
  logic cpl_push;
  cpl_t cpl_in;
  cpl_t cpl_out;
  logic [$clog2(CplDepth+1)-1:0] cpl_count;
  logic no_credit_q;
  logic hdr_parity_q;
  logic data_parity_q;
  logic unused_checks;

  function automatic logic has_data(logic [3:0] opcode);
    return (opcode == RingWriteBack) || (opcode == RingWriteUnique) || (opcode == RingStash);
  endfunction

  // flits without a credit never enter the FIFO
  assign take = flit_valid_i && (crd_out_q != '0);

  // A flit without data that finds the FIFO empty is checked on its way in
  // and skips the RAM, which keeps an unloaded read at one ingress cycle.
  assign bypass = take && fifo_empty && out_free && cpl_room && !has_data(flit_hdr_i.opcode);
  assign push = take && !bypass;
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
      .head_data_ok_o(head_data_ok),
      .pop_i(head_pop),
      .count_o(fifo_count),
      .empty_o(fifo_empty)
  );

  // field checks, on the port flit while the FIFO is empty
  assign hdr = fifo_empty ? flit_hdr_i : head_hdr;
  assign data_ok = fifo_empty ? port_data_ok : head_data_ok;
  assign hdr_ok = !(^hdr);
  assign op_known = (hdr.opcode >= RingRead) && (hdr.opcode <= RingInv);
  assign size_ok = (hdr.opcode == RingRead) ? (hdr.size != 3'd7) : (hdr.size == 3'd6);
  assign aligned = (hdr.addr[LineOffW-1:0] & ~({LineOffW{1'b1}} << hdr.size)) == '0;
  assign part_ok = {1'b0, hdr.part} < part_count_i;

  assign drop = !hdr_ok;
  assign refuse = hdr_ok && !(data_ok && op_known && size_ok && aligned && part_ok);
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
  assign ready_to_act = head_valid && (!refuse || cpl_room);
  assign write_ready = ready_to_act && out_free && carries_data;
  assign act = bypass || (ready_to_act && out_free && (!carries_data || enc_grant_i));
  assign act_pop = act && !carries_data;
  assign out_load = act && (forward || release_source);

  // a write leaves the head once the encoder has read word 1
  assign head_pop = (act_pop && !bypass) || (enc_q == EncSecond);
  assign pop = bypass || head_pop;
  assign cpl_push = act && refuse;

  // write data goes to the encoder shared with the neighbouring port
  assign enc_want_o = write_ready;
  assign enc_line_o = head_data;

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
      check_q[0] <= enc_check_i;
    end
    if (enc_q == EncSecond) begin
      check_q[1] <= enc_check_i;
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
    req_o.port = PortId[PortW-1:0];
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

  assign unused_checks = ^cpl_count;

  `DORL_ASSERT(credits_conserved,
               32'(fifo_count) + 32'(crd_out_q) + 32'(crd_owed_q) + 32'(crd_q) == RingFifoDepth)
  `DORL_ASSERT(no_credit_before_init, !init_done_i |-> !crd_o)
  `DORL_ASSERT(req_held, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `DORL_ASSERT(cpl_not_lost, cpl_push |-> cpl_room)
  `DORL_ASSERT(refused_never_forwarded, out_load && refuse |-> op == OpRelease)
  `DORL_ASSERT(release_is_resend, out_load && op == OpRelease |-> !hdr.allow_retry)
  `DORL_ASSERT(bypass_without_data, bypass |-> !carries_data)
  `DORL_ASSERT(write_stays_at_head, enc_q != EncIdle |-> head_valid && !bypass)
  `DORL_ASSERT(write_output_busy, enc_q == EncSecond |-> !out_valid_q)
  `DORL_ASSERT(no_act_while_encoding, enc_q == EncSecond |-> !act)
  `DORL_ASSERT(write_start_granted, out_load && carries_data |-> enc_grant_i && enc_want_o)
  `DORL_ASSERT(cpl_count_range, 32'(cpl_count) <= CplDepth)
  `DORL_ASSERT_KNOWN(flit_valid_known, flit_valid_i)
  `DORL_ASSERT(flit_hdr_known, flit_valid_i |-> !$isunknown(flit_hdr_i))

endmodule
