module dorl_ring_rsp_credit_check (
    input logic clk_i,
    input logic rst_ni,
    input logic crd_i,
    input logic send_i,
    input logic [31:0] crd_q_i
);

  localparam int unsigned RspCredits = 8;

  // credits the block holds, as the link rules give them
  logic [31:0] held_q;
  logic excess;
  assign excess = crd_i && !send_i && (held_q == RspCredits);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + 32'(crd_i && !excess) - 32'(send_i);
    end
  end

  rsp_credits_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q == crd_q_i)
  else $error("response credits held differ from the credits given less the flits sent");

  rsp_credits_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= RspCredits)
  else $error("response credits held above the most the receiver may give");

  rsp_send_credit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !send_i || held_q != '0)
  else $error("response flit sent without a credit");

endmodule
