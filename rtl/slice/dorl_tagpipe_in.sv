`include "dorl_assert.svh"

module dorl_tagpipe_in
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    input logic tp_req_valid_i,
    input tp_req_t tp_req_i,
    output logic tp_req_ready_o,
    input logic sop_req_valid_i,
    input tp_req_t sop_req_i,
    output logic sop_req_ready_o,

    input logic t1_valid_i,
    input logic [SetW-1:0] t1_set_i,
    input logic t2_valid_i,
    input logic [SetW-1:0] t2_set_i,
    input tp_kind_e t2_kind_i,
    input trk_id_t t2_trk_i,
    input logic t3_valid_i,
    input logic [SetW-1:0] t3_set_i,
    input tp_kind_e t3_kind_i,
    input trk_id_t t3_trk_i,
    input logic t4_we_i,
    input logic t4_bank_i,

    output logic t0_accept_o,
    output tp_req_t t0_req_o,
    output logic t0_chain_o,
    output logic t0_near_o
);

  localparam int unsigned SopWaitMax = 4;
  localparam int unsigned SopWaitW = $clog2(SopWaitMax + 1);

  logic trk_take;
  tp_req_t trk_req;
  logic sop_take;
  logic sop_valid;
  tp_req_t sop_req;

  // T0 admission, held back by any op of the set still in flight
  function automatic logic set_free(logic [SetW-1:0] set);
    logic blocked;
    blocked = (t1_valid_i && t1_set_i == set) || (t2_valid_i && t2_set_i == set)
        || (t3_valid_i && t3_set_i == set) || (t4_we_i && t4_bank_i == set[0]);
    return init_done_i && !blocked;
  endfunction

  // A slot TpSetWay may follow one of its own slot at T2 or T3 in the same set. It reads no bank
  // and takes the row its predecessor leaves at T4, so the bank write does not hold it back.
  logic sop_t1_same;
  logic sop_t2_same;
  logic sop_t3_same;
  logic sop_chain;

  assign sop_t1_same = t1_valid_i && t1_set_i == sop_req.set;
  assign sop_t2_same = t2_valid_i && t2_set_i == sop_req.set;
  assign sop_t3_same = t3_valid_i && t3_set_i == sop_req.set;
  assign sop_chain = init_done_i && sop_req.kind == TpSetWay && !sop_t1_same
      && (sop_t2_same || sop_t3_same)
      && !(sop_t2_same && !(t2_kind_i == TpSetWay && t2_trk_i == sop_req.trk))
      && !(sop_t3_same && !(t3_kind_i == TpSetWay && t3_trk_i == sop_req.trk));

  // Tracker requests pass a two-entry skid buffer, so the ready leaves a flop. An empty buffer
  // passes the request on in its own cycle, which keeps the hit latency.
  logic [1:0] skid_count_q;
  tp_req_t [1:0] skid_q;
  logic skid_ready_q;
  logic skid_push;
  logic skid_pop;
  logic [1:0] skid_count_d;

  logic trk_valid;
  logic trk_free;
  logic sop_free;
  logic sop_first;
  logic [SopWaitW-1:0] sop_wait_q;

  // A slot request that is not taken at once waits in a one-entry register, so the slot ready
  // leaves a flop. An empty register passes the request on in its own cycle.
  logic sop_in_valid_q;
  tp_req_t sop_in_q;
  logic sop_in_ready_q;
  logic sop_in_valid_d;

  assign sop_valid = sop_in_valid_q || (sop_req_valid_i && sop_in_ready_q);
  assign sop_req = sop_in_valid_q ? sop_in_q : sop_req_i;
  assign sop_in_valid_d = sop_valid && !sop_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sop_in_valid_q <= 1'b0;
      sop_in_ready_q <= 1'b1;
      sop_in_q <= '0;
    end else begin
      sop_in_valid_q <= sop_in_valid_d;
      sop_in_ready_q <= !sop_in_valid_d;
      if (!sop_in_valid_q) begin
        sop_in_q <= sop_req_i;
      end
    end
  end

  assign sop_req_ready_o = sop_in_ready_q;

  assign trk_valid = (skid_count_q != '0) || tp_req_valid_i;
  assign trk_req = (skid_count_q != '0) ? skid_q[0] : tp_req_i;

  // the slot port goes after the trackers until it has waited SopWaitMax cycles
  assign trk_free = set_free(trk_req.set);
  assign sop_free = set_free(sop_req.set) || sop_chain;
  assign sop_first = sop_wait_q == SopWaitW'(SopWaitMax);
  assign sop_take = sop_valid && sop_free && (sop_first || !(trk_valid && trk_free));
  assign trk_take = trk_valid && trk_free && !(sop_valid && sop_free && sop_first);
  assign t0_accept_o = trk_take || sop_take;
  assign t0_req_o = sop_take ? sop_req : trk_req;
  assign t0_chain_o = sop_take && sop_chain;
  assign t0_near_o = sop_t2_same;

  assign tp_req_ready_o = skid_ready_q;
  assign skid_push = tp_req_valid_i && skid_ready_q && !(skid_count_q == '0 && trk_take);
  assign skid_pop = (skid_count_q != '0) && trk_take;
  assign skid_count_d = skid_count_q + 2'(skid_push) - 2'(skid_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skid_count_q <= '0;
      skid_ready_q <= 1'b1;
      skid_q <= '0;
    end else begin
      skid_count_q <= skid_count_d;
      skid_ready_q <= skid_count_d != 2'd2;
      if (skid_pop) begin
        skid_q[0] <= skid_push ? tp_req_i : skid_q[1];
      end else if (skid_push) begin
        skid_q[skid_count_q[0]] <= tp_req_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sop_wait_q <= '0;
    end else if (!sop_valid || sop_take) begin
      sop_wait_q <= '0;
    end else if (!sop_first) begin
      sop_wait_q <= sop_wait_q + 1'b1;
    end
  end


  `DORL_ASSERT(chain_not_free, sop_chain |-> !set_free(sop_req.set))
  `DORL_ASSERT(one_port_per_cycle, !(trk_take && sop_take))
  `DORL_ASSERT(sop_wait_bound, sop_first && sop_valid && sop_free |-> sop_take)
  `DORL_ASSERT(sop_trk_number, sop_take |-> sop_req.trk >= trk_id_t'(SopTrkBase))
  `DORL_ASSERT(sop_in_ready_empty, sop_in_ready_q == !sop_in_valid_q)
  `DORL_ASSERT(trk_number, trk_take |-> trk_req.trk < trk_id_t'(NumTrk))
  `DORL_ASSERT(skid_in_range, skid_count_q <= 2'd2)
  `DORL_ASSERT(skid_ready_room, skid_ready_q == (skid_count_q != 2'd2))
  `DORL_ASSERT(sop_no_credit, sop_take |-> !sop_req.credit)
  `DORL_ASSERT_KNOWN(req_valid_known, tp_req_valid_i)
  `DORL_ASSERT_KNOWN(req_known, tp_req_valid_i ? tp_req_i : '0)
  `DORL_ASSERT_KNOWN(sop_valid_known, sop_req_valid_i)
  `DORL_ASSERT_KNOWN(sop_req_known, sop_req_valid_i ? sop_req_i : '0)

endmodule
