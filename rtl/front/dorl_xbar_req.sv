`include "dorl_assert.svh"

module dorl_xbar_req
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0] req_valid_i,
    input line_req_t [NumPorts-1:0] req_i,
    output logic [NumPorts-1:0] req_ready_o,

    output logic [NumSlices-1:0] slice_req_valid_o,
    output line_req_t [NumSlices-1:0] slice_req_o,
    input logic [NumSlices-1:0][NumPorts-1:0] slice_acc_trk_i,
    input logic [NumSlices-1:0][NumPorts-1:0] slice_acc_rsp_i
);

  logic [NumPorts-1:0] ready_q;
  logic [NumPorts-1:0] cand_valid;
  line_req_t [NumPorts-1:0] cand;
  logic [NumPorts-1:0][SliceW-1:0] cand_slice;
  logic [NumPorts-1:0] cand_taken;
  logic [NumPorts-1:0] head_valid_q;
  line_req_t [NumPorts-1:0] head_q;
  logic [NumSlices-1:0][NumPorts-1:0] eligible;
  logic [NumSlices-1:0][NumPorts-1:0] grant;
  logic [NumSlices-1:0][PortW-1:0] winner;
  logic [NumSlices-1:0] any_eligible;
  logic [NumSlices-1:0] out_valid_q;
  line_req_t [NumSlices-1:0] out_q;

  // The ready toward each port is the registered not-full flag of a
  // two-entry skid buffer. An empty buffer passes the port request straight
  // to the arbiters, so an unloaded request loses no cycle here.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_skid
    logic tail_valid_q;
    line_req_t tail_q;
    logic [SliceW-1:0] head_slice_q;
    logic [SliceW-1:0] tail_slice_q;
    logic [SliceW-1:0] port_slice;
    logic push;
    logic head_load;
    logic head_from_tail;
    logic tail_load;
    logic head_valid_d;
    logic tail_valid_d;

    assign port_slice = slice_of(req_i[p].addr);
    assign push = req_valid_i[p] && ready_q[p];

    assign cand_valid[p] = head_valid_q[p] || req_valid_i[p];
    assign cand[p] = head_valid_q[p] ? head_q[p] : req_i[p];
    assign cand_slice[p] = head_valid_q[p] ? head_slice_q : port_slice;

    // entries move up as the head leaves
    assign head_from_tail = tail_valid_q && cand_taken[p];
    assign head_load = head_valid_q[p] ? (cand_taken[p] && (tail_valid_q || push)) :
        (push && !cand_taken[p]);
    assign tail_load = push && head_valid_q[p] && !(cand_taken[p] && !tail_valid_q);
    assign head_valid_d = head_valid_q[p] ? (!cand_taken[p] || tail_valid_q || push) :
        (push && !cand_taken[p]);
    assign tail_valid_d = tail_valid_q ? !cand_taken[p] : tail_load;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q[p] <= 1'b0;
        tail_valid_q <= 1'b0;
        ready_q[p] <= 1'b1;
      end else begin
        head_valid_q[p] <= head_valid_d;
        tail_valid_q <= tail_valid_d;
        ready_q[p] <= !tail_valid_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (head_load) begin
        head_q[p] <= head_from_tail ? tail_q : req_i[p];
        head_slice_q <= head_from_tail ? tail_slice_q : port_slice;
      end
      if (tail_load) begin
        tail_q <= req_i[p];
        tail_slice_q <= port_slice;
      end
    end

    `DORL_ASSERT(ready_is_room, ready_q[p] == !tail_valid_q)
    `DORL_ASSERT(tail_behind_head, tail_valid_q |-> head_valid_q[p])
    `DORL_ASSERT(taken_needs_candidate, cand_taken[p] |-> cand_valid[p])
    `DORL_ASSERT(slice_in_range, cand_valid[p] |-> (32'(cand_slice[p]) < NumSlices))
  end

  assign req_ready_o = ready_q;

  function automatic logic heads_kept(logic [NumPorts-1:0] held, logic [NumPorts-1:0] valid,
                                      line_req_t [NumPorts-1:0] previous,
                                      line_req_t [NumPorts-1:0] current);
    for (int p = 0; p < NumPorts; p++) begin
      if (held[p] && (!valid[p] || current[p] != previous[p])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // sampled-value history is shared between generate iterations in Verilator,
  // so this check is written once over all ports.
  `DORL_ASSERT(head_held, heads_kept($past(head_valid_q & ~cand_taken), head_valid_q,
                                     $past(head_q), head_q))

  // ports whose head can enter each slice
  always_comb begin
    for (int s = 0; s < NumSlices; s++) begin
      for (int p = 0; p < NumPorts; p++) begin
        logic accept;
        if (cand[p].op == OpRelease) begin
          accept = 1'b1;
        end else if (cand[p].admit == AdmitWait) begin
          accept = slice_acc_trk_i[s][p];
        end else begin
          accept = slice_acc_rsp_i[s][p];
        end
        eligible[s][p] = cand_valid[p] && (32'(cand_slice[p]) == s) && accept;
      end
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : gen_slice
    dorl_rr_arb #(
        .N(NumPorts)
    ) u_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(eligible[s]),
        .advance_i(1'b1),
        .gnt_o(grant[s]),
        .idx_o(winner[s]),
        .valid_o(any_eligible[s])
    );

    // slice input register, admitted by the slice in the next cycle
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q[s] <= 1'b0;
      end else begin
        out_valid_q[s] <= any_eligible[s];
      end
    end

    // the register loads in every cycle, its contents count only when valid
    always_ff @(posedge clk_i) begin
      out_q[s] <= cand[winner[s]];
    end

    `DORL_ASSERT(grant_onehot, $onehot0(grant[s]))
    `DORL_ASSERT_KNOWN(out_valid_known, out_valid_q[s])
    `DORL_ASSERT(out_fields_known,
                 out_valid_q[s] |-> !$isunknown({out_q[s].op, out_q[s].admit, out_q[s].port}))
    `DORL_ASSERT(out_hashes_here, out_valid_q[s] |-> (32'(slice_of(out_q[s].addr)) == s))
  end

  assign slice_req_valid_o = out_valid_q;
  assign slice_req_o = out_q;

  // a port's head goes to exactly one slice
  always_comb begin
    cand_taken = '0;
    for (int s = 0; s < NumSlices; s++) begin
      cand_taken |= grant[s];
    end
  end

  function automatic logic one_slice_each(logic [NumSlices-1:0][NumPorts-1:0] grants);
    for (int p = 0; p < NumPorts; p++) begin
      logic [NumSlices-1:0] column;
      for (int s = 0; s < NumSlices; s++) begin
        column[s] = grants[s][p];
      end
      if (!$onehot0(column)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  `DORL_ASSERT(one_slice_per_port, one_slice_each(grant))

endmodule
