`include "dorl_assert.svh"

module dorl_xbar_req
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0] req_valid_i,
    input line_req_t [NumPorts-1:0] req_i,
    input logic [NumPorts-1:0][SliceW-1:0] req_slice_i,
    output logic [NumPorts-1:0] req_ready_o,

    output logic [NumSlices-1:0] slice_req_valid_o,
    output line_req_t [NumSlices-1:0] slice_req_o,
    input logic [NumSlices-1:0][NumPorts-1:0] slice_acc_trk_i,
    input logic [NumSlices-1:0][NumPorts-1:0] slice_acc_rsp_i
);

  logic [NumSlices-1:0][NumPorts-1:0] eligible;
  logic [NumSlices-1:0][NumPorts-1:0] grant;
  logic [NumSlices-1:0][PortW-1:0] winner;
  logic [NumSlices-1:0] any_eligible;
  logic [NumSlices-1:0] out_valid_q;
  line_req_t [NumSlices-1:0] out_q;

  // ports whose head can enter each slice
  always_comb begin
    for (int s = 0; s < NumSlices; s++) begin
      for (int p = 0; p < NumPorts; p++) begin
        logic accept;
        if (req_i[p].op == OpRelease) begin
          accept = 1'b1;
        end else if (req_i[p].admit == AdmitWait) begin
          accept = slice_acc_trk_i[s][p];
        end else begin
          accept = slice_acc_rsp_i[s][p];
        end
        eligible[s][p] = req_valid_i[p] && (32'(req_slice_i[p]) == s) && accept;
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
      out_q[s] <= req_i[winner[s]];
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
    req_ready_o = '0;
    for (int s = 0; s < NumSlices; s++) begin
      req_ready_o |= grant[s];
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
  `DORL_ASSERT(ready_needs_valid, (req_ready_o & ~req_valid_i) == '0)

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    `DORL_ASSERT(slice_in_range, req_valid_i[p] |-> (32'(req_slice_i[p]) < NumSlices))
  end

endmodule
