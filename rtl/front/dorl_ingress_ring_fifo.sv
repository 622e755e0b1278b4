`include "dorl_assert.svh"

module dorl_ingress_ring_fifo
  import dorl_pkg::*;
#(
    localparam int unsigned CountW = $clog2(RingFifoDepth + 2)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic push_valid_i,
    input ring_req_hdr_t push_hdr_i,
    input logic [LineBits-1:0] push_data_i,

    output logic head_valid_o,
    output ring_req_hdr_t head_hdr_o,
    output logic [LineBits-1:0] head_data_o,
    output logic head_data_ok_o,
    input logic pop_i,

    output logic [CountW-1:0] count_o,
    output logic empty_o
);

  localparam int unsigned PtrW = $clog2(RingFifoDepth);
  localparam int unsigned RamCountW = $clog2(RingFifoDepth + 1);

  typedef struct packed {
    ring_req_hdr_t hdr;
    logic [LineBits-1:0] data;
  } flit_t;

  logic stage_valid_q;
  flit_t stage_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [RamCountW-1:0] ram_count_q;
  logic head_valid_q;
  logic empty_q;
  logic [RamCountW-1:0] ram_count_d;
  logic [RamCountW-1:0] count_kept;
  logic [RamCountW-1:0] count_less;
  logic head_valid_d;
  flit_t push_flit;
  flit_t ram_rdata;
  logic ram_read;

  // The macro needs more hold than a flit port gives, so a pushed flit is
  // registered and written into the RAM one cycle later.
  assign push_flit.hdr  = push_hdr_i;
  assign push_flit.data = push_data_i;

  always_ff @(posedge clk_i) begin
    stage_q <= push_flit;
  end

  // The RAM output register is the head, so the flit is checked and
  // encoded straight from the macro.
  assign ram_read = (ram_count_q != '0) && (!head_valid_q || pop_i);

  dorl_ram_1r1w #(
      .Depth(RingFifoDepth),
      .Width($bits(flit_t)),
      .Kind (7)
  ) u_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(stage_valid_q),
      .waddr_i(wr_ptr_q),
      .wdata_i(stage_q),
      .re_i(ram_read),
      .raddr_i(rd_ptr_q),
      .rdata_o(ram_rdata)
  );

  // The pop is decided late in the cycle, so both counts are formed ahead
  // of it, and the empty flag takes it in its last gate. A read never finds
  // the RAM empty, which is what lets the flag skip the new count.
  assign count_kept   = ram_count_q + RamCountW'(stage_valid_q);
  assign count_less   = count_kept - 1'b1;
  assign ram_count_d  = ram_read ? count_less : count_kept;
  assign head_valid_d = ram_read || (head_valid_q && !pop_i);

  // the empty flag is a register because the field checks select on it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      ram_count_q <= '0;
      head_valid_q <= 1'b0;
      empty_q <= 1'b1;
    end else begin
      stage_valid_q <= push_valid_i;
      empty_q <= !push_valid_i && !stage_valid_q && (ram_count_q == '0) && (!head_valid_q || pop_i);
      if (stage_valid_q) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      ram_count_q  <= ram_count_d;
      head_valid_q <= head_valid_d;
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_hdr_o = ram_rdata.hdr;
  assign head_data_o = ram_rdata.data;
  assign head_data_ok_o = !(^{ram_rdata.data, ram_rdata.hdr.data_parity});
  assign count_o = CountW'(ram_count_q) + CountW'(head_valid_q) + CountW'(stage_valid_q);
  assign empty_o = empty_q;

  `DORL_ASSERT(no_overflow, stage_valid_q |-> ram_count_q < RamCountW'(RingFifoDepth))
  `DORL_ASSERT(empty_matches_count, empty_o == (count_o == '0))
  `DORL_ASSERT(count_in_range, count_o <= CountW'(RingFifoDepth))
  `DORL_ASSERT(pop_needs_valid, pop_i |-> head_valid_o)
  `DORL_ASSERT(head_held, head_valid_o && !pop_i |=> head_valid_o && $stable
                          ({head_hdr_o, head_data_o}))
  `DORL_ASSERT_KNOWN(push_valid_known, push_valid_i)

endmodule
