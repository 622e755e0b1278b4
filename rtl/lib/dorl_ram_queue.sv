`include "dorl_assert.svh"

module dorl_ram_queue #(
    parameter int unsigned Depth = 4,
    parameter type T = logic [31:0],
    parameter int unsigned Kind = 0,
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned RamCountW = $clog2(Depth + 1),
    localparam int unsigned CountW = $clog2(Depth + 2)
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

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [RamCountW-1:0] ram_count_q;
  logic [CountW-1:0] count_q;
  logic head_valid_q;
  logic push;
  logic pop;
  logic read;
  logic [$bits(T)-1:0] ram_rdata;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == Depth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // The RAM output register is the head, because the wrapper keeps its read data while no read
  // is made. An entry is read out of the RAM as soon as the head is free or leaves.
  assign push_ready_o = (ram_count_q != RamCountW'(Depth));
  assign push = push_valid_i && push_ready_o;
  assign pop = head_valid_q && pop_ready_i;
  assign read = (ram_count_q != '0) && (!head_valid_q || pop_ready_i);

  dorl_ram_1r1w #(
      .Depth(Depth),
      .Width($bits(T)),
      .Kind (Kind)
  ) u_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(push),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_data_i),
      .re_i(read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // pointers, RAM count and the held count with the head included
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      count_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (read) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      ram_count_q <= ram_count_q + RamCountW'(push) - RamCountW'(read);
      count_q <= count_q + CountW'(push) - CountW'(pop);
      if (read) begin
        head_valid_q <= 1'b1;
      end else if (pop_ready_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  assign pop_valid_o = head_valid_q;
  assign pop_data_o = T'(ram_rdata);
  assign count_o = count_q;

  `DORL_ASSERT_KNOWN(push_valid_known, push_valid_i)
  `DORL_ASSERT_KNOWN(pop_ready_known, pop_ready_i)
  `DORL_ASSERT(no_overflow, push_valid_i |-> push_ready_o)
  `DORL_ASSERT(pop_held, pop_valid_o && !pop_ready_i |=> pop_valid_o)
  `DORL_ASSERT(pop_stable, pop_valid_o && !pop_ready_i |=> $stable(pop_data_o))
  `DORL_ASSERT(count_matches, 32'(count_q) == 32'(ram_count_q) + 32'(head_valid_q))
  // constant for some depths
  /* verilator lint_off CMPCONST */
  `DORL_ASSERT(ram_count_in_range, ram_count_q <= RamCountW'(Depth))
  /* verilator lint_on CMPCONST */

endmodule
