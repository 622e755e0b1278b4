`include "dorl_assert.svh"

module dorl_rspq_in
  import dorl_pkg::*;
#(
    parameter bit KeepData = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic in_valid_i,
    input line_rsp_t in_i,
    output logic in_ready_o,

    output logic out_valid_o,
    output line_rsp_t out_o,
    input logic out_take_i
);

  localparam int unsigned Depth = 3;
  localparam int unsigned CountW = $clog2(Depth + 1);

  line_rsp_t in_q;
  logic in_valid_q;
  logic in_ready_q;
  logic ready_q;
  logic push;
  logic room;
  logic [CountW-1:0] count;

  // A response is captured in every cycle together with the ready that was shown, so the channel
  // meets only flops here. The ready counts a shown ready as a take, because the valid input
  // reaches nothing but its capture flop, and the FIFO has a third entry to keep the rate.
  always_ff @(posedge clk_i) begin
    in_q <= in_i;
    if (!KeepData) begin
      in_q.data <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_ready_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      in_valid_q <= in_valid_i;
      in_ready_q <= ready_q;
      ready_q <= (32'(count) + 32'(push) - 32'(out_valid_o && out_take_i) + 32'(ready_q)) < Depth;
    end
  end

  assign push = in_valid_q && in_ready_q;

  dorl_fifo #(
      .Depth(Depth),
      .T(line_rsp_t)
  ) u_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(push),
      .push_ready_o(room),
      .push_data_i(in_q),
      .pop_valid_o(out_valid_o),
      .pop_ready_i(out_take_i),
      .pop_data_o(out_o),
      .count_o(count)
  );

  assign in_ready_o = ready_q;

  `DORL_ASSERT(push_has_room, push |-> room)
  `DORL_ASSERT(take_has_entry, out_take_i |-> out_valid_o)
  `DORL_ASSERT_KNOWN(in_valid_known, in_valid_i)

endmodule
