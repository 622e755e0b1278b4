`include "dorl_assert.svh"

module dorl_fifo #(
    parameter int unsigned Depth = 4,
    parameter type T = logic [31:0],
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_valid_i,
    output logic push_ready_o,
    input T push_data_i,
    output logic pop_valid_o,
    input logic pop_ready_i,
    output T pop_data_o,
    output logic [CountW-1:0] count_o
);

  T entries_q[Depth];
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign push_ready_o = (count_q != CountW'(Depth));
  assign pop_valid_o = (count_q != '0);
  assign pop_data_o = entries_q[head_q];
  assign count_o = count_q;
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
    end else begin
      if (push) begin
        tail_q <= next_ptr(tail_q);
      end
      if (pop) begin
        head_q <= next_ptr(head_q);
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      entries_q[tail_q] <= push_data_i;
    end
  end

  `DORL_ASSERT(no_overflow, push_valid_i && !push_ready_o |-> !push)
  // constant for some depths
  /* verilator lint_off CMPCONST */
  `DORL_ASSERT(count_in_range, count_q <= CountW'(Depth))
  /* verilator lint_on CMPCONST */
  `DORL_ASSERT(push_held, push_valid_i && !push_ready_o |=> push_valid_i)

endmodule
