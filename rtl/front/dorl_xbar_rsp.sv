`include "dorl_assert.svh"

module dorl_xbar_rsp
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumSlices-1:0][NumPorts-1:0] slice_rsp_valid_i,
    input line_rsp_t [NumSlices-1:0][NumPorts-1:0] slice_rsp_i,
    output logic [NumSlices-1:0][NumPorts-1:0] slice_rsp_ready_o,

    output logic [NumPorts-1:0] rsp_valid_o,
    output line_rsp_t [NumPorts-1:0] rsp_o,
    input logic [NumPorts-1:0] rsp_ready_i
);

  localparam int unsigned SliceIdxW = (NumSlices > 1) ? $clog2(NumSlices) : 1;

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    logic [NumSlices-1:0] head_valid;
    logic [NumSlices-1:0] grant;
    logic [SliceIdxW-1:0] winner;
    logic any_valid;
    logic load;
    logic out_valid_q;
    line_rsp_t out_q;

    for (genvar s = 0; s < NumSlices; s++) begin : gen_slice
      assign head_valid[s] = slice_rsp_valid_i[s][p];
      assign slice_rsp_ready_o[s][p] = grant[s] && load;
    end

    // the output register takes a new head whenever it is empty or drained
    assign load = !out_valid_q || rsp_ready_i[p];

    dorl_rr_arb #(
        .N(NumSlices)
    ) u_arb (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .req_i(head_valid),
        .advance_i(load),
        .gnt_o(grant),
        .idx_o(winner),
        .valid_o(any_valid)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
      end else if (load) begin
        out_valid_q <= any_valid;
      end
    end

    always_ff @(posedge clk_i) begin
      if (load && any_valid) begin
        out_q <= slice_rsp_i[winner][p];
      end
    end

    assign rsp_valid_o[p] = out_valid_q;
    assign rsp_o[p] = out_q;

    `DORL_ASSERT_KNOWN(out_valid_known, out_valid_q)
    `DORL_ASSERT(out_held, out_valid_q && !rsp_ready_i[p] |=> out_valid_q)
    `DORL_ASSERT(out_port_matches, out_valid_q |-> (32'(out_q.port) == p))
    `DORL_ASSERT(out_kind_known, out_valid_q |-> !$isunknown({out_q.kind, out_q.status, out_q.src}))
  end

  function automatic logic held_stable(logic [NumPorts-1:0] held,
                                       line_rsp_t [NumPorts-1:0] previous,
                                       line_rsp_t [NumPorts-1:0] current);
    for (int p = 0; p < NumPorts; p++) begin
      if (held[p] && current[p] != previous[p]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // sampled-value history is shared between generate iterations in Verilator,
  // so this check is written once over all ports.
  `DORL_ASSERT(out_stable, held_stable($past(rsp_valid_o & ~rsp_ready_i), $past(rsp_o), rsp_o))

endmodule
