`include "dorl_assert.svh"

module dorl_ingress_ring_enc
  import dorl_pkg::*;
#(
    localparam int unsigned Users = 2
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [Users-1:0] want_i,
    output logic [Users-1:0] grant_o,
    input logic [Users-1:0][LineBits-1:0] line_i,
    output logic [CheckBits-1:0] check_o
);

  logic busy_q;
  logic owner_q;
  logic turn_q;
  logic [2*Users-1:0] select_q;
  logic [2*Users-1:0] select_d;
  logic busy_d;
  logic owner_d;
  logic turn_d;
  logic start;
  logic pass;
  logic [WordBits-1:0] enc_data;
  logic [CodeBits-1:0] enc_code;
  logic unused_code;

  // A write holds the encoder for two cycles, word 0 in the cycle it
  // starts and word 1 in the next. Only the port holding the turn may
  // start, so one port's head never waits on the other port's checks.
  assign grant_o[0] = !busy_q && !turn_q;
  assign grant_o[1] = !busy_q && turn_q;
  assign start = |(want_i & grant_o);

  // the turn moves on only when the other port has a write waiting
  assign pass = (start || !want_i[turn_q]) && want_i[!turn_q];

  assign busy_d = start;
  assign owner_d = start ? turn_q : owner_q;
  assign turn_d = pass ? !turn_q : turn_q;

  // one-hot word select, {port 1 word 1, port 1 word 0, port 0 word 1, port 0 word 0}
  assign select_d = {busy_d && owner_d, !busy_d && turn_d, busy_d && !owner_d, !busy_d && !turn_d};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      owner_q  <= 1'b0;
      turn_q   <= 1'b0;
      select_q <= (2 * Users)'(1);
    end else begin
      busy_q   <= busy_d;
      owner_q  <= owner_d;
      turn_q   <= turn_d;
      select_q <= select_d;
    end
  end

  always_comb begin
    enc_data = '0;
    for (int user = 0; user < Users; user++) begin
      for (int word = 0; word < WordsPerLine; word++) begin
        enc_data |= line_i[user][word*WordBits+:WordBits] & {WordBits{select_q[2*user+word]}};
      end
    end
  end

  dorl_ecc_enc u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  assign check_o = enc_code[WordBits+:CheckBits];
  assign unused_code = ^enc_code[WordBits-1:0];

  `DORL_ASSERT(one_start, $onehot0(want_i & grant_o))
  `DORL_ASSERT(select_onehot, $onehot(select_q))
  `DORL_ASSERT(owner_waits, busy_q |-> !want_i[owner_q])
  `DORL_ASSERT_KNOWN(want_known, want_i)

endmodule
