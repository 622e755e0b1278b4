module dorl_egress_chk
  import dorl_pkg::*;
(
    input code_line_t code_i,
    output logic [LineBits-1:0] data_o,
    output logic bad_o,
    output logic parity_o
);

  localparam int unsigned RowCount = dorl_egress_tbl_pkg::ChkRowCount;

  logic [WordsPerLine-1:0] word_bad;
  logic [WordsPerLine-1:0] word_parity;

  // The rows span S1 and the overall parity, which together are nonzero for
  // every pattern of one to three flipped bits in a word, so S3 is left out.
  // Nothing is corrected at a port.
  for (genvar w = 0; w < WordsPerLine; w++) begin : gen_word
    logic [RowCount-1:0] check;

    always_comb begin
      for (int unsigned row = 0; row < RowCount; row++) begin
        check[row] = ^(code_i[w] & dorl_egress_tbl_pkg::ChkRows[row]);
      end
    end

    assign word_bad[w] = (check != '0);
    assign word_parity[w] = ^(check & dorl_egress_tbl_pkg::ParityMix);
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
