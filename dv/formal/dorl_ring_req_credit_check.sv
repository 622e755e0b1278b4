module dorl_ring_req_credit_check
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flit_valid_i,
    input logic crd_o,
    input logic [31:0] fifo_count_i,
    input logic [31:0] crd_owed_i,
    input logic crd_q_i
);

  // credits held by the sender, as the link rules give them
  logic [31:0] sender_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sender_q <= '0;
    end else begin
      sender_q <= sender_q + 32'(crd_o) - 32'(flit_valid_i && (sender_q != '0));
    end
  end

  req_credits_sum :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sender_q + fifo_count_i + crd_owed_i + 32'(crd_q_i) == RingFifoDepth)
  else $error("request credits do not add up to the FIFO depth");

  req_credits_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sender_q <= RingFifoDepth)
  else $error("sender holds more request credits than the FIFO depth");

endmodule
