`include "dorl_assert.svh"

module dorl_ingress_ring_fifo
  import dorl_pkg::*;
#(
    localparam int unsigned CountW = $clog2(RingFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic push_valid_i,
    input ring_req_hdr_t push_hdr_i,
    input logic [LineBits-1:0] push_data_i,

    output logic head_valid_o,
    output ring_req_hdr_t head_hdr_o,
    output logic [LineBits-1:0] head_data_o,
    output logic head_hdr_ok_o,
    output logic head_data_ok_o,
    input logic pop_i,

    output logic [CountW-1:0] count_o,
    output logic empty_o
);

  localparam int unsigned BodyDepth = RingFifoDepth - 1;
  localparam int unsigned PtrW = $clog2(BodyDepth);

  typedef struct packed {
    ring_req_hdr_t hdr;
    logic [LineBits-1:0] data;
  } flit_t;

  flit_t head_q;
  logic head_valid_q;
  logic head_hdr_ok_q;
  logic head_data_ok_q;
  flit_t body_q[BodyDepth];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] body_count_q;
  logic body_empty_q;
  logic empty_q;

  flit_t push_flit;
  flit_t head_d;
  logic head_free;
  logic head_load;
  logic head_valid_d;
  logic body_push;
  logic body_pop;
  logic [CountW-1:0] body_count_d;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == BodyDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  // The FIFO is a head register with the older flits behind it, all in
  // flops below the macro threshold, so no write pin needs hold repair. The
  // head is a register, so the checks and the encoder never wait for the
  // read multiplexer, and its parity is found as it is loaded.
  assign push_flit.hdr = push_hdr_i;
  assign push_flit.data = push_data_i;

  assign head_free = !head_valid_q || pop_i;
  assign head_load = head_free && (!body_empty_q || push_valid_i);
  assign head_d = body_empty_q ? push_flit : body_q[rd_ptr_q];
  assign body_push = push_valid_i && !(head_free && body_empty_q);
  assign body_pop = head_free && !body_empty_q;

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= head_d;
      head_hdr_ok_q <= !(^head_d.hdr);
      head_data_ok_q <= !(^{head_d.data, head_d.hdr.data_parity});
    end
    if (body_push) begin
      body_q[wr_ptr_q] <= push_flit;
    end
  end

  assign head_valid_d = head_load || (head_valid_q && !pop_i);
  assign body_count_d = body_count_q + CountW'(body_push) - CountW'(body_pop);

  // the empty flags are registers because the checks and the head load select on them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      body_count_q <= '0;
      body_empty_q <= 1'b1;
      empty_q <= 1'b1;
    end else begin
      head_valid_q <= head_valid_d;
      if (body_push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      if (body_pop) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      body_count_q <= body_count_d;
      body_empty_q <= (body_count_d == '0);
      empty_q <= !head_valid_d;
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_hdr_o = head_q.hdr;
  assign head_data_o = head_q.data;
  assign head_hdr_ok_o = head_hdr_ok_q;
  assign head_data_ok_o = head_data_ok_q;
  assign count_o = body_count_q + CountW'(head_valid_q);
  assign empty_o = empty_q;

  `DORL_ASSERT(no_overflow, push_valid_i |-> count_o < CountW'(RingFifoDepth))
  `DORL_ASSERT(body_behind_head, !body_empty_q |-> head_valid_q)
  `DORL_ASSERT(body_empty_matches, body_empty_q == (body_count_q == '0))
  `DORL_ASSERT(empty_matches_count, empty_q == (count_o == '0))
  `DORL_ASSERT(count_in_range, count_o <= CountW'(RingFifoDepth))
  `DORL_ASSERT(pop_needs_valid, pop_i |-> head_valid_o)
  `DORL_ASSERT(head_held, head_valid_o && !pop_i |=> head_valid_o && $stable
                          ({head_hdr_o, head_data_o}))
  `DORL_ASSERT(pointers_follow_count,
               (body_count_q == CountW'(BodyDepth) || body_count_q == '0) == (wr_ptr_q == rd_ptr_q))
  `DORL_ASSERT(head_parity_matches,
               head_valid_o |-> head_data_ok_o == !(^{head_data_o, head_hdr_o.data_parity}))
  `DORL_ASSERT_KNOWN(push_valid_known, push_valid_i)

endmodule
