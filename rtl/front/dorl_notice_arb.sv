`include "dorl_assert.svh"

module dorl_notice_arb
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumSlices-1:0] slice_notice_valid_i,
    input notice_t [NumSlices-1:0] slice_notice_i,
    output logic [NumSlices-1:0] slice_notice_ready_o,

    output logic notice_valid_o,
    output notice_t notice_o,
    input logic notice_ready_i
);

  localparam int unsigned SliceIdxW = (NumSlices > 1) ? $clog2(NumSlices) : 1;
  localparam int unsigned SkidDepth = 3;
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);
  localparam int unsigned RoomW = $clog2(SkidDepth + 4);

  logic [NumSlices-1:0] ready_q;
  logic [NumSlices-1:0] ready_last_q;
  logic [NumSlices-1:0][RoomW-1:0] promised;
  logic [NumSlices-1:0] push_ready;
  logic [NumSlices-1:0] push;
  logic [NumSlices-1:0] pop;
  logic [NumSlices-1:0] held;
  notice_t [NumSlices-1:0] head;
  logic [NumSlices-1:0][SkidCountW-1:0] count;

  logic [NumSlices-1:0] grant;
  logic [SliceIdxW-1:0] winner;
  logic any_held;
  logic out_load;
  logic out_valid_q;
  logic out_empty_q;
  notice_t out_q;

  // Buffer per slice. A slice registers the ready and sends two cycles after it, so the ready
  // stays high only while the buffer has room for the notices that the last two readies allowed
  // and one more, without counting on a later pop.
  for (genvar s = 0; s < NumSlices; s++) begin : gen_skid
    assign push[s] = slice_notice_valid_i[s];

    dorl_fifo #(
        .Depth(SkidDepth),
        .T(notice_t)
    ) u_skid (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_valid_i(push[s]),
        .push_ready_o(push_ready[s]),
        .push_data_i(slice_notice_i[s]),
        .pop_valid_o(held[s]),
        .pop_ready_i(pop[s]),
        .pop_data_o(head[s]),
        .count_o(count[s])
    );

    assign promised[s] = RoomW'(count[s]) + RoomW'(push[s]) - RoomW'(pop[s]) + RoomW'(ready_q[s])
        + RoomW'(ready_last_q[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q[s] <= 1'b1;
        ready_last_q[s] <= 1'b0;
      end else begin
        ready_q[s] <= promised[s] < RoomW'(SkidDepth);
        ready_last_q[s] <= ready_q[s];
      end
    end

    `DORL_ASSERT(push_room, push[s] |-> push_ready[s])
  end

  assign slice_notice_ready_o = ready_q;

  // one slice per cycle into the output register
  dorl_rr_arb #(
      .N(NumSlices)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(held),
      .advance_i(out_load),
      .gnt_o(grant),
      .idx_o(winner),
      .valid_o(any_held)
  );

  // The load uses an inverted copy of the valid flag, which synthesis does not merge with it, so
  // that the port flop drives only the port.
  assign out_load = out_empty_q || notice_ready_i;
  assign pop = out_load ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_empty_q <= 1'b1;
    end else if (out_load) begin
      out_valid_q <= any_held;
      out_empty_q <= !any_held;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load && any_held) begin
      out_q <= head[winner];
    end
  end

  assign notice_valid_o = out_valid_q;
  assign notice_o = out_q;

  `DORL_ASSERT_KNOWN(notice_ready_known, notice_ready_i)
  `DORL_ASSERT_KNOWN(slice_valid_known, slice_notice_valid_i)
  `DORL_ASSERT(pop_held, (pop & ~held) == '0)
  `DORL_ASSERT(out_empty_flag, out_empty_q == !out_valid_q)
  `DORL_ASSERT(notice_held, notice_valid_o && !notice_ready_i |=> notice_valid_o && $stable
                            (notice_o))

endmodule
