module dorl_egress_chk
  import dorl_pkg::*;
(
    input code_line_t code_i,
    output logic [LineBits-1:0] data_o,
    output logic bad_o
);

  logic [WordsPerLine-1:0] word_clean;
  ecc_syn_t [WordsPerLine-1:0] syn_unused;

  for (genvar w = 0; w < WordsPerLine; w++) begin : gen_word
    dorl_ecc_syn u_syn (
        .code_i(code_i[w]),
        .syn_o (syn_unused[w]),
        .zero_o(word_clean[w])
    );
    assign data_o[w*WordBits+:WordBits] = code_i[w][WordBits-1:0];
  end

  assign bad_o = !(&word_clean);

endmodule
