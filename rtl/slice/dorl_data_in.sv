`include "dorl_assert.svh"

module dorl_data_in
  import dorl_pkg::*;
#(
    parameter int unsigned WqDepth  = 4,
    parameter int unsigned NumPairs = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic hop_valid_i,
    input data_op_t hop_i,
    output logic hop_ready_o,
    input logic dop_valid_i,
    input data_op_t dop_i,
    output logic dop_ready_o,
    input logic sop_dop_valid_i,
    input data_op_t sop_dop_i,
    output logic sop_dop_ready_o,

    input logic wq_full_i,
    input logic [WqDepth-1:0] wq_valid_i,
    input logic [WqDepth-1:0][SetW-1:0] wq_set_i,
    input logic [WqDepth-1:0][WayW-1:0] wq_way_i,
    input trk_id_t cur_trk_i,
    input logic [SetW-1:0] cur_set_i,
    input logic [WayW-1:0] cur_way_i,
    input line_addr_t cur_addr_i,
    input logic cur_poison_i,
    input logic [WordsPerLine-1:0] cur_part_i,
    input logic rmw_want_i,
    input logic [NumPairs-1:0] word0_now_i,
    input logic [NumPairs-1:0] word1_next_i,

    input logic rd_second_i,
    input logic room_i,
    input logic line_a_valid_i,
    input data_op_t line_a_i,
    input logic line_b_valid_i,
    input data_op_t line_b_i,
    input data_op_t line_c_i,
    input data_op_t line_d_i,
    input logic dirty_i,
    input logic [3:0] dirty_q_i,

    output logic eng_hazard_o,
    output logic rmw_go_o,
    output logic rd_go_o,
    output data_op_t rd_op_o,
    output logic [WordsPerLine-1:0] rd_used_o,
    output logic wq_push_o,
    output trk_id_t wq_trk_o,
    output logic [SetW-1:0] wq_set_o,
    output logic [WayW-1:0] wq_way_o,
    output line_addr_t wq_addr_o,
    output logic wq_poison_o,
    output logic take_o
);

  localparam int unsigned TrkPassLimit = 2;
  localparam int unsigned TrkPassW = $clog2(TrkPassLimit + 1);
  localparam int unsigned OpPorts = 3;
  localparam int unsigned TrkPort = 0;
  localparam int unsigned SopPort = 1;
  localparam int unsigned HitPort = 2;

  // reads whose corrected words are written back
  function automatic logic writes_back(data_op_e op);
    return (op == DoRdRsp) || (op == DoRdLbuf) || (op == DoRdScrub) || (op == DoRdKeep);
  endfunction

  function automatic logic same_way(data_op_e op, logic [SetW-1:0] op_set, logic [WayW-1:0] op_way,
                                    logic [SetW-1:0] set, logic [WayW-1:0] way);
    return writes_back(op) && (op_set == set) && (op_way == way);
  endfunction

  function automatic logic from_sop(trk_id_t trk);
    return 32'(trk) >= SopTrkBase;
  endfunction

  function automatic logic pair_free(logic pair, logic [NumPairs-1:0] word0_now,
                                     logic [NumPairs-1:0] word1_next);
    return !word0_now[pair] && !word1_next[pair];
  endfunction

  // skid buffers
  logic [OpPorts-1:0] head_valid;
  data_op_t head[OpPorts];
  logic [OpPorts-1:0] head_stored;
  logic [OpPorts-1:0] head_slot;
  logic [OpPorts-1:0] go;
  logic [1:0] slot_valid[OpPorts];
  data_op_t [1:0] slot[OpPorts];
  logic [1:0] store[OpPorts];
  logic [1:0] free[OpPorts];

  // order between the hit and tracker buffers
  logic [1:0] hop_older_q[2];
  logic [1:0] dop_older_q[2];
  logic [1:0] hop_head_older;
  logic [1:0] dop_head_older;
  logic dop_accept;
  logic hop_blocked;
  logic dop_blocked;

  // start rules
  logic [OpPorts-1:0] is_rd;
  logic [OpPorts-1:0] hazard;
  logic [OpPorts-1:0] fits;
  logic [TrkPassW-1:0] trk_passed_q;
  logic trk_turn;
  logic trk_first;
  logic rd_slot;
  logic rmw_go;
  logic sop_set_in_queue;
  logic trk_set_in_sop_reads;
  logic hop_set_in_sop_reads;

  dorl_data_skid u_trk_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(dop_valid_i),
      .in_i(dop_i),
      .in_ready_o(dop_ready_o),
      .head_valid_o(head_valid[TrkPort]),
      .head_o(head[TrkPort]),
      .head_stored_o(head_stored[TrkPort]),
      .head_slot_o(head_slot[TrkPort]),
      .take_i(go[TrkPort]),
      .slot_valid_o(slot_valid[TrkPort]),
      .slot_o(slot[TrkPort]),
      .store_o(store[TrkPort]),
      .free_o(free[TrkPort])
  );

  dorl_data_skid u_sop_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(sop_dop_valid_i),
      .in_i(sop_dop_i),
      .in_ready_o(sop_dop_ready_o),
      .head_valid_o(head_valid[SopPort]),
      .head_o(head[SopPort]),
      .head_stored_o(head_stored[SopPort]),
      .head_slot_o(head_slot[SopPort]),
      .take_i(go[SopPort]),
      .slot_valid_o(slot_valid[SopPort]),
      .slot_o(slot[SopPort]),
      .store_o(store[SopPort]),
      .free_o(free[SopPort])
  );

  dorl_data_skid u_hit_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(hop_valid_i),
      .in_i(hop_i),
      .in_ready_o(hop_ready_o),
      .head_valid_o(head_valid[HitPort]),
      .head_o(head[HitPort]),
      .head_stored_o(head_stored[HitPort]),
      .head_slot_o(head_slot[HitPort]),
      .take_i(go[HitPort]),
      .slot_valid_o(slot_valid[HitPort]),
      .slot_o(slot[HitPort]),
      .store_o(store[HitPort]),
      .free_o(free[HitPort])
  );

  // Each stored hit or tracker op records which ops of the other buffer were accepted before it.
  // A tracker op accepted in the same cycle as a hit op counts as the older one, because its
  // tag lookup came first.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hop_older_q <= '{default: '0};
      dop_older_q <= '{default: '0};
    end else begin
      for (int i = 0; i < 2; i++) begin
        if (store[HitPort][i]) begin
          hop_older_q[i] <= (slot_valid[TrkPort] & ~free[TrkPort]) | store[TrkPort];
        end else begin
          hop_older_q[i] <= hop_older_q[i] & ~free[TrkPort];
        end
        if (store[TrkPort][i]) begin
          dop_older_q[i] <= slot_valid[HitPort] & ~free[HitPort];
        end else begin
          dop_older_q[i] <= dop_older_q[i] & ~free[HitPort];
        end
      end
    end
  end

  assign dop_accept = dop_valid_i && dop_ready_o;
  assign hop_head_older = head_stored[HitPort] ? hop_older_q[head_slot[HitPort]] :
      slot_valid[TrkPort];
  assign dop_head_older = head_stored[TrkPort] ? dop_older_q[head_slot[TrkPort]] :
      slot_valid[HitPort];

  // a hit op and a tracker op of one set and way leave in the order they were accepted
  always_comb begin
    hop_blocked = !head_stored[HitPort] && dop_accept && (dop_i.set == head[HitPort].set) &&
        (dop_i.way == head[HitPort].way);
    dop_blocked = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (slot_valid[TrkPort][i] && hop_head_older[i] &&
          (slot[TrkPort][i].set == head[HitPort].set) &&
          (slot[TrkPort][i].way == head[HitPort].way)) begin
        hop_blocked = 1'b1;
      end
      if (slot_valid[HitPort][i] && dop_head_older[i] &&
          (slot[HitPort][i].set == head[TrkPort].set) &&
          (slot[HitPort][i].way == head[TrkPort].way)) begin
        dop_blocked = 1'b1;
      end
    end
  end

  // read ops wait for older writes and pending write-backs of their way
  always_comb begin
    for (int port = 0; port < OpPorts; port++) begin
      hazard[port] = 1'b0;
      for (int i = 0; i < WqDepth; i++) begin
        if (wq_valid_i[i] && (wq_set_i[i] == head[port].set) &&
            (wq_way_i[i] == head[port].way)) begin
          hazard[port] = 1'b1;
        end
      end
      if ((|dirty_q_i[1:0]) && same_way(
              line_c_i.op, line_c_i.set, line_c_i.way, head[port].set, head[port].way
          )) begin
        hazard[port] = 1'b1;
      end
      if ((|dirty_q_i[3:2]) && same_way(
              line_d_i.op, line_d_i.set, line_d_i.way, head[port].set, head[port].way
          )) begin
        hazard[port] = 1'b1;
      end
      if (dirty_i && same_way(
              line_b_i.op, line_b_i.set, line_b_i.way, head[port].set, head[port].way
          )) begin
        hazard[port] = 1'b1;
      end
    end
  end

  // the write engine waits for reads of its way whose write-back must land first
  always_comb begin
    eng_hazard_o = 1'b0;
    if (line_a_valid_i && same_way(
            line_a_i.op, line_a_i.set, line_a_i.way, cur_set_i, cur_way_i
        )) begin
      eng_hazard_o = 1'b1;
    end
    if (line_b_valid_i && same_way(
            line_b_i.op, line_b_i.set, line_b_i.way, cur_set_i, cur_way_i
        )) begin
      eng_hazard_o = 1'b1;
    end
    if ((|dirty_q_i[1:0]) && same_way(
            line_c_i.op, line_c_i.set, line_c_i.way, cur_set_i, cur_way_i
        )) begin
      eng_hazard_o = 1'b1;
    end
    if ((|dirty_q_i[3:2]) && same_way(
            line_d_i.op, line_d_i.set, line_d_i.way, cur_set_i, cur_way_i
        )) begin
      eng_hazard_o = 1'b1;
    end
  end

  // set-level ops and tracker or hit ops never share a set
  always_comb begin
    sop_set_in_queue = 1'b0;
    for (int i = 0; i < WqDepth; i++) begin
      if (wq_valid_i[i] && (wq_set_i[i] == head[SopPort].set)) begin
        sop_set_in_queue = 1'b1;
      end
    end
  end

  function automatic logic sop_read_of(logic valid, trk_id_t trk, logic [SetW-1:0] line_set,
                                       logic [SetW-1:0] set);
    return valid && from_sop(trk) && (line_set == set);
  endfunction

  always_comb begin
    trk_set_in_sop_reads =
        sop_read_of(line_a_valid_i, line_a_i.trk, line_a_i.set, head[TrkPort].set) ||
        sop_read_of(line_b_valid_i, line_b_i.trk, line_b_i.set, head[TrkPort].set) ||
        sop_read_of(|dirty_q_i[1:0], line_c_i.trk, line_c_i.set, head[TrkPort].set) ||
        sop_read_of(|dirty_q_i[3:2], line_d_i.trk, line_d_i.set, head[TrkPort].set);
    hop_set_in_sop_reads =
        sop_read_of(line_a_valid_i, line_a_i.trk, line_a_i.set, head[HitPort].set) ||
        sop_read_of(line_b_valid_i, line_b_i.trk, line_b_i.set, head[HitPort].set) ||
        sop_read_of(|dirty_q_i[1:0], line_c_i.trk, line_c_i.set, head[HitPort].set) ||
        sop_read_of(|dirty_q_i[3:2], line_d_i.trk, line_d_i.set, head[HitPort].set);
  end

  // A dirty line blocks the read start in its decision cycle, because a line started then would
  // reach the output in the cycle of the corrected one.
  assign rd_slot = !rd_second_i && !dirty_i;
  assign rmw_go  = rmw_want_i && rd_slot && pair_free(cur_set_i[0], word0_now_i, word1_next_i);

  always_comb begin
    for (int port = 0; port < OpPorts; port++) begin
      is_rd[port] = (head[port].op != DoWrLbuf);
      if (is_rd[port]) begin
        fits[port] = rd_slot && !rmw_go && !hazard[port] && room_i &&
            pair_free(head[port].set[0], word0_now_i, word1_next_i);
      end else begin
        fits[port] = !wq_full_i && room_i;
      end
    end
  end

  // The hit op goes first and the set-op port next, so that a step streams its reads back to
  // back. A tracker op at the head is passed by at most TrkPassLimit ops of the other two ports,
  // then it takes the next start that it fits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_passed_q <= '0;
    end else if (!head_valid[TrkPort] || go[TrkPort]) begin
      trk_passed_q <= '0;
    end else if (!trk_turn && (go[HitPort] || go[SopPort])) begin
      trk_passed_q <= trk_passed_q + 1'b1;
    end
  end

  assign trk_turn = (trk_passed_q == TrkPassW'(TrkPassLimit));
  assign trk_first = trk_turn && head_valid[TrkPort] && fits[TrkPort] && !dop_blocked;
  assign go[HitPort] = head_valid[HitPort] && fits[HitPort] && !hop_blocked && !trk_first;
  assign go[SopPort] = head_valid[SopPort] && fits[SopPort] && !go[HitPort] && !trk_first;
  assign go[TrkPort] = head_valid[TrkPort] && fits[TrkPort] && !dop_blocked && !go[HitPort] &&
      !go[SopPort];

  assign rmw_go_o = rmw_go;
  assign rd_go_o = rmw_go || go[HitPort] || go[SopPort] || (go[TrkPort] && is_rd[TrkPort]);
  assign take_o = |go;

  // a read-modify-write takes its line from the write engine
  always_comb begin
    rd_op_o   = '0;
    rd_used_o = '1;
    if (rmw_go) begin
      rd_op_o.op = DoWrLbuf;
      rd_op_o.trk = cur_trk_i;
      rd_op_o.set = cur_set_i;
      rd_op_o.way = cur_way_i;
      rd_op_o.addr = cur_addr_i;
      rd_op_o.poison = cur_poison_i;
      rd_used_o = cur_part_i;
    end else if (go[HitPort]) begin
      rd_op_o = head[HitPort];
    end else if (go[SopPort]) begin
      rd_op_o = head[SopPort];
    end else begin
      rd_op_o = head[TrkPort];
    end
  end

  assign wq_push_o = go[TrkPort] && !is_rd[TrkPort];
  assign wq_trk_o  = head[TrkPort].trk;
  assign wq_set_o  = head[TrkPort].set;
  assign wq_way_o  = head[TrkPort].way;
  assign wq_addr_o = head[TrkPort].addr;
  assign wq_poison_o = head[TrkPort].poison;

  logic unused_fields;
  assign unused_fields = ^{line_a_i.poison, line_a_i.port, line_a_i.src, line_a_i.txn, line_a_i.addr,
                           line_a_i.part, line_a_i.source, line_a_i.maint, line_b_i.poison,
                           line_b_i.port, line_b_i.src, line_b_i.txn, line_b_i.addr, line_b_i.part,
                           line_b_i.source, line_b_i.maint, line_c_i.poison, line_c_i.port,
                           line_c_i.src, line_c_i.txn, line_c_i.addr, line_c_i.part,
                           line_c_i.source, line_c_i.maint, line_d_i.poison, line_d_i.port,
                           line_d_i.src, line_d_i.txn, line_d_i.addr, line_d_i.part,
                           line_d_i.source, line_d_i.maint};

  `DORL_ASSERT(one_take, $onehot0(go))
  `DORL_ASSERT(trk_turn_has_op, trk_turn |-> head_valid[TrkPort])
  `DORL_ASSERT(no_read_past_write, go[TrkPort] && is_rd[TrkPort] |-> !hazard[TrkPort])
  `DORL_ASSERT(hop_no_read_past_write, go[HitPort] |-> !hazard[HitPort])
  `DORL_ASSERT(sop_no_read_past_write, go[SopPort] |-> !hazard[SopPort])
  `DORL_ASSERT(sop_set_apart_from_writes, go[SopPort] |-> !sop_set_in_queue)
  `DORL_ASSERT(trk_set_apart_from_sop, go[TrkPort] |-> !trk_set_in_sop_reads)
  `DORL_ASSERT(hop_set_apart_from_sop, go[HitPort] |-> !hop_set_in_sop_reads)
  `DORL_ASSERT(
      order_acyclic,
      ((hop_older_q[0][0] && dop_older_q[0][0]) || (hop_older_q[0][1] && dop_older_q[1][0]) || (hop_older_q[1][0] && dop_older_q[0][1]) || (hop_older_q[1][1] && dop_older_q[1][1])) == 1'b0)
  `DORL_ASSERT(hop_reads_only, hop_valid_i |-> (hop_i.op == DoRdRsp))
  `DORL_ASSERT(hop_trk_numbered, hop_valid_i |-> !from_sop(hop_i.trk))
  `DORL_ASSERT(dop_trk_numbered, dop_valid_i |-> !from_sop(dop_i.trk))
  `DORL_ASSERT(sop_trk_numbered, sop_dop_valid_i |-> from_sop(sop_dop_i.trk))
  `DORL_ASSERT(sop_reads_only,
               sop_dop_valid_i |-> sop_dop_i.op inside {DoRdVictim, DoRdKeep, DoRdScrub})
  `DORL_ASSERT(dop_held, dop_valid_i && !dop_ready_o |=> dop_valid_i && $stable(dop_i))
  `DORL_ASSERT(sop_dop_held, sop_dop_valid_i && !sop_dop_ready_o |=> sop_dop_valid_i && $stable
                             (sop_dop_i))

endmodule
