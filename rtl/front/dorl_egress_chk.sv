module dorl_egress_chk
  import dorl_pkg::*;
(
    input code_line_t code_i,
    output logic [LineBits-1:0] data_o,
    output logic bad_o,
    output logic parity_o
);

  localparam int unsigned GfBits = dorl_ecc_tbl_pkg::GfBits;
  localparam int unsigned BchBits = dorl_ecc_tbl_pkg::BchBits;

  logic [WordsPerLine-1:0] word_bad;
  logic [WordsPerLine-1:0] word_parity;

  // S1 and the overall parity alone are nonzero for every pattern of one to
  // three flipped bits, so S3 is left out here. Nothing is corrected at a port.
  for (genvar w = 0; w < WordsPerLine; w++) begin : gen_word
    logic [ GfBits-1:0] s1;
    logic [BchBits-1:0] bch_bits;

    assign bch_bits = code_i[w][BchBits-1:0];

    always_comb begin
      for (int unsigned row = 0; row < GfBits; row++) begin
        s1[row] = ^(bch_bits & dorl_ecc_tbl_pkg::SynS1Rows[row]);
      end
    end

    assign word_parity[w] = ^code_i[w];
    assign word_bad[w] = (s1 != '0) || word_parity[w];
    assign data_o[w*WordBits+:WordBits] = code_i[w][WordBits-1:0];
  end

  assign bad_o = |word_bad;

  // parity of the data bits, from the overall parity and the check bits
  always_comb begin
    parity_o = ^word_parity;
    for (int w = 0; w < WordsPerLine; w++) begin
      parity_o ^= ^code_i[w][CodeBits-1:WordBits];
    end
  end

endmodule
