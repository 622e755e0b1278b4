`include "dorl_assert.svh"

module dorl_data_skid
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic in_valid_i,
    input data_op_t in_i,
    output logic in_ready_o,

    output logic head_valid_o,
    output data_op_t head_o,
    output logic head_stored_o,
    output logic head_slot_o,
    input logic take_i,

    output logic [1:0] slot_valid_o,
    output data_op_t [1:0] slot_o,
    output logic [1:0] store_o,
    output logic [1:0] free_o
);

  logic [1:0] valid_q;
  data_op_t [1:0] slot_q;
  logic head_q;
  logic ready_q;
  logic accept;
  logic stored;
  logic tail;
  logic [1:0] valid_d;

  // An op presented to an empty buffer passes straight through, so it can start in the cycle
  // it arrives. Only an op that is not taken at once is stored.
  assign accept = in_valid_i && ready_q;
  assign stored = |valid_q;
  assign tail = head_q ^ stored;

  assign head_valid_o = stored || accept;
  assign head_o = stored ? slot_q[head_q] : in_i;
  assign head_stored_o = stored;
  assign head_slot_o = head_q;

  always_comb begin
    store_o = '0;
    free_o  = '0;
    if (stored && take_i) begin
      free_o[head_q] = 1'b1;
    end
    if (accept && (stored || !take_i)) begin
      store_o[tail] = 1'b1;
    end
  end

  assign valid_d = (valid_q & ~free_o) | store_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= 1'b0;
      ready_q <= 1'b1;
    end else begin
      valid_q <= valid_d;
      ready_q <= valid_d != 2'b11;
      if (free_o != '0) begin
        head_q <= !head_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < 2; i++) begin
      if (store_o[i]) begin
        slot_q[i] <= in_i;
      end
    end
  end

  assign in_ready_o = ready_q;
  assign slot_valid_o = valid_q;
  assign slot_o = slot_q;

  `DORL_ASSERT(ready_matches_room, ready_q == (valid_q != 2'b11))
  `DORL_ASSERT(take_has_head, take_i |-> head_valid_o)
  `DORL_ASSERT(store_one, $onehot0(store_o))
  `DORL_ASSERT(store_into_free, (store_o & valid_q) == '0)
  `DORL_ASSERT(head_is_oldest, (valid_q == 2'b01 || valid_q == 2'b10) |-> valid_q[head_q])
  `DORL_ASSERT_KNOWN(in_valid_known, in_valid_i)
  `DORL_ASSERT_KNOWN(take_known, take_i)

endmodule
