module dorl_ring_credit_formal
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic [NumPorts-1:0] ring_req_valid_i,
    input ring_req_hdr_t [NumPorts-1:0] ring_req_hdr_i,
    input logic [NumPorts-1:0][LineBits-1:0] ring_req_data_i,
    input logic [NumPorts-1:0] rsp_valid_i,
    input line_rsp_t [NumPorts-1:0] rsp_i,
    input logic [NumPorts-1:0] req_ready_i,
    input logic [NumPorts-1:0] receiver_give_i,
    input logic [NumPorts-1:0] receiver_drain_i,
    input logic [PartW:0] part_count_i,
    input logic init_done_i
);

  localparam int unsigned RspCredits = 8;
  localparam int unsigned CountW = 5;
  localparam logic [1:0] EncIdle = 2'd0;

  logic rst_ni;
  logic [NumPorts-1:0] ring_req_crd;
  logic [NumPorts-1:0] ring_rsp_valid;
  logic [NumPorts-1:0] ring_rsp_crd;
  logic [NumPorts-1:0] rsp_ready;
  logic [NumPorts-1:0] rsp_granted_q;
  logic [NumPorts-1:0] rsp_valid;
  line_rsp_t [NumPorts-1:0] rsp;
  logic [NumPorts-1:0][CountW-1:0] sender_credits_q;
  logic [NumPorts-1:0][CountW-1:0] receiver_free_q;
  logic [NumPorts-1:0][CountW-1:0] receiver_held_q;

  // reset in the first cycle
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  dorl_ingress_ring u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ring_req_valid_i(ring_req_valid_i),
      .ring_req_hdr_i(ring_req_hdr_i),
      .ring_req_data_i(ring_req_data_i),
      .ring_req_crd_o(ring_req_crd),
      .ring_rsp_valid_o(ring_rsp_valid),
      .ring_rsp_hdr_o(),
      .ring_rsp_data_o(),
      .ring_rsp_crd_i(ring_rsp_crd),
      .req_valid_o(),
      .req_o(),
      .req_ready_i(req_ready_i),
      .rsp_valid_i(rsp_valid),
      .rsp_i(rsp),
      .rsp_ready_o(rsp_ready),
      .link_err_o(),
      .part_count_i(part_count_i),
      .init_done_i(init_done_i)
  );

  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    // crossbar presents a response only in the cycle after a grant
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rsp_granted_q[p] <= 1'b0;
      end else begin
        rsp_granted_q[p] <= rsp_ready[p];
      end
    end
    assign rsp_valid[p] = rsp_valid_i[p] && rsp_granted_q[p];
    always_comb begin
      rsp[p] = rsp_i[p];
      rsp[p].port = PortW'(p);
    end

    // sender keeps the credits returned so far, a flit without one is discarded
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sender_credits_q[p] <= '0;
      end else begin
        sender_credits_q[p] <= sender_credits_q[p] + CountW'(ring_req_crd[p])
            - CountW'(ring_req_valid_i[p] && (sender_credits_q[p] != '0));
      end
    end

    // receiver hands out its free slots as credits and drains at will
    assign ring_rsp_crd[p] = receiver_give_i[p] && (receiver_free_q[p] != '0);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        receiver_free_q[p] <= CountW'(RspCredits);
        receiver_held_q[p] <= '0;
      end else begin
        receiver_free_q[p] <= receiver_free_q[p] - CountW'(ring_rsp_crd[p])
            + CountW'(receiver_drain_i[p] && (receiver_held_q[p] != '0));
        receiver_held_q[p] <= receiver_held_q[p] + CountW'(ring_rsp_valid[p])
            - CountW'(receiver_drain_i[p] && (receiver_held_q[p] != '0));
      end
    end
  end

`ifdef CHECK_REQ_CREDITS
  for (genvar p = 0; p < NumPorts; p++) begin : gen_req_check
    localparam int unsigned BodyDepth = RingFifoDepth - 1;
    logic [CountW-1:0] buffered;
    logic [CountW-1:0] owed;
    logic [CountW-1:0] returning;
    logic [CountW-1:0] body_count;
    logic [CountW-1:0] wr_ptr;
    logic [CountW-1:0] rd_ptr;
    logic [CountW-1:0] body_span;
    assign buffered = CountW'(u_dut.gen_port[p].u_port.u_req.fifo_count);
    assign owed = CountW'(u_dut.gen_port[p].u_port.u_req.crd_owed_q);
    assign returning = CountW'(u_dut.gen_port[p].u_port.u_req.crd_q);
    assign body_count = CountW'(u_dut.gen_port[p].u_port.u_req.u_fifo.body_count_q);
    assign wr_ptr = CountW'(u_dut.gen_port[p].u_port.u_req.u_fifo.wr_ptr_q);
    assign rd_ptr = CountW'(u_dut.gen_port[p].u_port.u_req.u_fifo.rd_ptr_q);
    assign body_span = (wr_ptr >= rd_ptr) ? wr_ptr - rd_ptr : wr_ptr + CountW'(BodyDepth) - rd_ptr;

    always_comb begin
      if (rst_ni) begin
        assert (32'(sender_credits_q[p]) + 32'(buffered) + 32'(owed) + 32'(returning)
                == RingFifoDepth);
        assert (sender_credits_q[p] <= CountW'(RingFifoDepth));

        // supporting invariants of the credit mirror and the FIFO pointers
        assert (sender_credits_q[p] == CountW'(u_dut.gen_port[p].u_port.u_req.crd_out_q));
        assert (wr_ptr < CountW'(BodyDepth) && rd_ptr < CountW'(BodyDepth));
        assert (body_count == body_span || (body_count == CountW'(BodyDepth) && body_span == '0));
        assert (buffered == body_count + CountW'(u_dut.gen_port[p].u_port.u_req.u_fifo.head_valid_q));
        assert (buffered <= CountW'(RingFifoDepth));
        assert (u_dut.gen_port[p].u_port.u_req.u_fifo.body_empty_q == (body_count == '0));
        assert (u_dut.gen_port[p].u_port.u_req.u_fifo.head_valid_q || body_count == '0);
        assert (u_dut.gen_port[p].u_port.u_req.u_fifo.empty_q == (buffered == '0));
        assert (u_dut.gen_port[p].u_port.u_req.enc_q == EncIdle
                || u_dut.gen_port[p].u_port.u_req.head_valid);
      end
    end
  end
`endif

`ifdef CHECK_RSP_CREDITS
  for (genvar p = 0; p < NumPorts; p++) begin : gen_rsp_check
    logic [CountW-1:0] held;
    assign held = CountW'(u_dut.gen_port[p].u_port.u_rsp.crd_q);

    always_comb begin
      if (rst_ni) begin
        assert (32'(receiver_free_q[p]) + 32'(receiver_held_q[p]) + 32'(ring_rsp_valid[p])
                + 32'(held) == RspCredits);
        assert (held <= CountW'(RspCredits));
      end
    end
  end
`endif

endmodule
