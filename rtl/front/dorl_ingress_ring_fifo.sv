`include "dorl_assert.svh"

module dorl_ingress_ring_fifo
  import dorl_pkg::*;
#(
    localparam int unsigned CountW = $clog2(RingFifoDepth + 3)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic push_valid_i,
    input ring_req_hdr_t push_hdr_i,
    input logic [LineBits-1:0] push_data_i,

    output logic pop_valid_o,
    output ring_req_hdr_t pop_hdr_o,
    output logic [LineBits-1:0] pop_data_o,
    output logic pop_hdr_ok_o,
    output logic pop_data_ok_o,
    input logic pop_ready_i,

    output logic [CountW-1:0] count_o
);

  localparam int unsigned PtrW = $clog2(RingFifoDepth);
  localparam int unsigned RamCountW = $clog2(RingFifoDepth + 1);

  typedef struct packed {
    ring_req_hdr_t hdr;
    logic [LineBits-1:0] data;
  } flit_t;

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [RamCountW-1:0] ram_count_q;
  flit_t ram_rdata;
  logic stage_valid_q;
  logic stage_from_ram_q;
  flit_t stage_q;
  logic head_valid_q;
  flit_t head_q;
  logic head_hdr_ok_q;
  logic head_data_ok_q;

  logic head_free;
  logic stage_to_head;
  logic stage_free;
  logic bypass;
  logic stage_push;
  logic ram_read;
  logic ram_write;
  flit_t push_flit;
  flit_t stage_flit;
  flit_t head_d;

  // A flit goes to the head, else the stage, else the RAM, so the head never
  // waits a cycle for a RAM read. Parity is checked on the way into the head
  // to keep it off the crossbar path.
  assign head_free = !head_valid_q || pop_ready_i;
  assign stage_to_head = head_free && stage_valid_q;
  assign stage_free = !stage_valid_q || stage_to_head;
  assign bypass = head_free && !stage_valid_q && (ram_count_q == '0) && push_valid_i;
  assign stage_push = stage_free && (ram_count_q == '0) && push_valid_i && !bypass;
  assign ram_read = stage_free && (ram_count_q != '0);
  assign ram_write = push_valid_i && !bypass && !stage_push;

  assign push_flit.hdr = push_hdr_i;
  assign push_flit.data = push_data_i;

  dorl_ram_1r1w #(
      .Depth(RingFifoDepth),
      .Width($bits(flit_t)),
      .Kind (7)
  ) u_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(ram_write),
      .waddr_i(wr_ptr_q),
      .wdata_i(push_flit),
      .re_i(ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  assign stage_flit = stage_from_ram_q ? ram_rdata : stage_q;
  assign head_d = stage_valid_q ? stage_flit : push_flit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      stage_valid_q <= 1'b0;
      stage_from_ram_q <= 1'b0;
      head_valid_q <= 1'b0;
      head_hdr_ok_q <= 1'b0;
      head_data_ok_q <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + RamCountW'(ram_write) - RamCountW'(ram_read);
      if (stage_free) begin
        stage_valid_q <= ram_read || stage_push;
        stage_from_ram_q <= ram_read;
      end
      if (head_free) begin
        head_valid_q   <= stage_to_head || bypass;

        // parity checks
        head_hdr_ok_q  <= !(^head_d.hdr);
        head_data_ok_q <= !(^head_d.data ^ head_d.hdr.data_parity);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_push) begin
      stage_q <= push_flit;
    end
    if (stage_to_head || bypass) begin
      head_q <= head_d;
    end
  end

  assign pop_valid_o = head_valid_q;
  assign pop_hdr_o = head_q.hdr;
  assign pop_data_o = head_q.data;
  assign pop_hdr_ok_o = head_hdr_ok_q;
  assign pop_data_ok_o = head_data_ok_q;
  assign count_o = CountW'(ram_count_q) + CountW'(stage_valid_q) + CountW'(head_valid_q);

  `DORL_ASSERT(no_overflow, push_valid_i |-> ram_count_q < RamCountW'(RingFifoDepth))
  `DORL_ASSERT(count_in_range, count_o <= CountW'(RingFifoDepth))
  `DORL_ASSERT(stage_behind_head, stage_valid_q |-> head_valid_q)
  `DORL_ASSERT(ram_behind_stage, ram_count_q != '0 |-> stage_valid_q)
  `DORL_ASSERT(one_destination, $onehot0({bypass, stage_push, ram_write}))
  `DORL_ASSERT(pop_needs_valid, pop_ready_i |-> pop_valid_o)
  `DORL_ASSERT(head_held, pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable
                          ({pop_hdr_o, pop_data_o, pop_hdr_ok_o, pop_data_ok_o}))
  `DORL_ASSERT_KNOWN(push_valid_known, push_valid_i)

endmodule
