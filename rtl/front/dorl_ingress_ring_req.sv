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

    output logic link_no_credit_o,
    output logic link_hdr_parity_o,
    output logic link_data_parity_o,

    input logic [PartW:0] part_count_i,
    input logic init_done_i
);

  localparam int unsigned CrdW = $clog2(RingFifoDepth + 1);
  localparam int unsigned FifoCountW = $clog2(RingFifoDepth + 3);
  localparam int unsigned CplDepth = 2;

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
  ring_req_hdr_t hdr;
  logic [LineBits-1:0] data;
  logic hdr_ok;
  logic data_ok;
  logic op_known;
  logic size_ok;
  logic aligned;
  logic part_ok;
  logic refuse;
  logic drop;
  logic forward;
  logic release_source;
  logic pop;
  logic [FifoCountW-1:0] fifo_count;
  code_line_t code;

  logic cpl_room;
  logic cpl_push;
  cpl_t cpl_in;
  cpl_t cpl_out;
  logic [$clog2(CplDepth+1)-1:0] cpl_count;
  logic no_credit_q;
  logic hdr_parity_q;
  logic data_parity_q;
  logic unused_checks;

  // flits without a credit never enter the FIFO
  assign take = flit_valid_i && (crd_out_q != '0);

  dorl_ingress_ring_fifo u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(take),
      .push_hdr_i(flit_hdr_i),
      .push_data_i(flit_data_i),
      .pop_valid_o(head_valid),
      .pop_hdr_o(hdr),
      .pop_data_o(data),
      .pop_hdr_ok_o(hdr_ok),
      .pop_data_ok_o(data_ok),
      .pop_ready_i(pop),
      .count_o(fifo_count)
  );

  // field checks
  assign op_known = (hdr.opcode >= RingRead) && (hdr.opcode <= RingInv);
  assign size_ok = (hdr.opcode == RingRead) ? (hdr.size != 3'd7) : (hdr.size == 3'd6);
  assign aligned = (hdr.addr[LineOffW-1:0] & ~({LineOffW{1'b1}} << hdr.size)) == '0;
  assign part_ok = {1'b0, hdr.part} < part_count_i;

  assign drop = !hdr_ok;
  assign refuse = hdr_ok && !(data_ok && op_known && size_ok && aligned && part_ok);
  assign forward = hdr_ok && !refuse;
  assign release_source = refuse && !hdr.allow_retry;

  // write data is encoded as it leaves the FIFO
  for (genvar w = 0; w < WordsPerLine; w++) begin : gen_enc
    dorl_ecc_enc u_enc (
        .data_i(data[w*WordBits+:WordBits]),
        .code_o(code[w])
    );
  end

  // line request of the head flit
  always_comb begin
    req_o.admit = hdr.allow_retry ? AdmitRetry : AdmitReserved;
    req_o.addr = hdr.addr[AddrW-1:LineOffW];
    req_o.part = hdr.part;
    req_o.data = code;
    req_o.poison = 1'b0;
    req_o.stash_tgt = '0;
    req_o.mask = '0;
    req_o.port = PortId[PortW-1:0];
    req_o.src = hdr.src;
    req_o.txn = hdr.txn;

    unique case (hdr.opcode)
      RingWriteBack: begin
        req_o.op = OpWrite;
        req_o.mask = '1;
        req_o.poison = hdr.poison;
      end
      RingWriteUnique: begin
        req_o.op = OpWrite;
        req_o.mask = hdr.mask;
        req_o.poison = hdr.poison;
      end
      RingStash: begin
        req_o.op = OpStash;
        req_o.mask = '1;
        req_o.poison = hdr.poison;
        req_o.stash_tgt = hdr.stash_tgt;
      end
      RingClean: req_o.op = OpClean;
      RingCleanInv: req_o.op = OpCleanInv;
      RingInv: req_o.op = OpInv;
      default: req_o.op = OpRead;
    endcase

    // a refused resend frees the reservation its grant made
    if (release_source) begin
      req_o.op = OpRelease;
    end
  end

  // a refused resend goes to its slice as a release and waits for room for
  // its error completion first, so both leave in the same cycle.
  assign req_valid_o = head_valid && (forward || (release_source && cpl_room));
  assign pop = head_valid && (drop || (req_valid_o && req_ready_i) ||
                              (refuse && !release_source && cpl_room));
  assign cpl_push = pop && refuse;
  assign cpl_in.src = hdr.src;
  assign cpl_in.txn = hdr.txn;
  assign cpl_in.slice = slice_of(req_o.addr);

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
      hdr_parity_q  <= pop && drop;
      data_parity_q <= pop && hdr_ok && !data_ok;
    end
  end

  assign link_no_credit_o = no_credit_q;
  assign link_hdr_parity_o = hdr_parity_q;
  assign link_data_parity_o = data_parity_q;

  assign unused_checks = ^{fifo_count, cpl_count, hdr.data_parity, hdr.hdr_parity};

  `DORL_ASSERT(credits_conserved,
               32'(fifo_count) + 32'(crd_out_q) + 32'(crd_owed_q) + 32'(crd_q) == RingFifoDepth)
  `DORL_ASSERT(no_credit_before_init, !init_done_i |-> !crd_o)
  `DORL_ASSERT(req_held, req_valid_o && !req_ready_i |=> req_valid_o && $stable(req_o))
  `DORL_ASSERT(ready_needs_valid, req_ready_i |-> req_valid_o)
  `DORL_ASSERT(cpl_not_lost, cpl_push |-> cpl_room)
  `DORL_ASSERT(refused_never_forwarded, req_valid_o && refuse |-> req_o.op == OpRelease)
  `DORL_ASSERT(release_is_resend, req_valid_o && req_o.op == OpRelease |-> !hdr.allow_retry)
  `DORL_ASSERT(cpl_count_range, 32'(cpl_count) <= CplDepth)
  `DORL_ASSERT_KNOWN(flit_valid_known, flit_valid_i)
  `DORL_ASSERT(flit_hdr_known, flit_valid_i |-> !$isunknown(flit_hdr_i))

endmodule
