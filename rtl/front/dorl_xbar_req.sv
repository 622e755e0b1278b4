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
  logic [NumPorts-1:0] skid_valid_q;
  line_req_t [NumPorts-1:0] skid_q;
  logic [NumSlices-1:0][NumPorts-1:0] eligible;
  logic [NumSlices-1:0][NumPorts-1:0] grant;
  logic [NumSlices-1:0][PortW-1:0] winner;
  logic [NumSlices-1:0] any_eligible;
  logic [NumSlices-1:0] out_valid_q;
  line_req_t [NumSlices-1:0] out_q;

  // The ready toward each port is the registered empty flag of a one-entry
  // skid register. An empty register passes the port request straight to the
  // arbiters, so an unloaded request loses no cycle here, and a request that
  // is not granted in that cycle waits in the register.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_skid
    logic [SliceW-1:0] skid_slice_q;
    logic [SliceW-1:0] port_slice;
    logic skid_valid_d;

    assign port_slice = slice_of(req_i[p].addr);

    assign cand_valid[p] = skid_valid_q[p] || req_valid_i[p];
    assign cand[p] = skid_valid_q[p] ? skid_q[p] : req_i[p];
    assign cand_slice[p] = skid_valid_q[p] ? skid_slice_q : port_slice;
    assign skid_valid_d = cand_valid[p] && !cand_taken[p];

    // the ready register drives only the port, the valid flag is its copy here
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        skid_valid_q[p] <= 1'b0;
        ready_q[p] <= 1'b1;
      end else begin
        skid_valid_q[p] <= skid_valid_d;
        ready_q[p] <= !skid_valid_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!skid_valid_q[p]) begin
        skid_q[p] <= req_i[p];
        skid_slice_q <= port_slice;
      end
    end

    `DORL_ASSERT(ready_is_empty, ready_q[p] == !skid_valid_q[p])
    `DORL_ASSERT(taken_needs_candidate, cand_taken[p] |-> cand_valid[p])
    `DORL_ASSERT(slice_in_range, cand_valid[p] |-> (32'(cand_slice[p]) < NumSlices))
  end

  assign req_ready_o = ready_q;

  function automatic logic skid_kept(logic [NumPorts-1:0] held, logic [NumPorts-1:0] valid,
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
  `DORL_ASSERT(skid_held, skid_kept($past(skid_valid_q & ~cand_taken), skid_valid_q, $past(skid_q),
                                    skid_q))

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
