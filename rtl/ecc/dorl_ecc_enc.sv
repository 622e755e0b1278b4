module dorl_ecc_enc
  import dorl_pkg::*;
(
    input  logic [WordBits-1:0] data_i,
    output logic [CodeBits-1:0] code_o
);

  logic [CheckBits-1:0] check;

  // each check bit, overall parity included, is a parity of the data word alone
  always_comb begin
    for (int unsigned row = 0; row < CheckBits; row++) begin
      check[row] = ^(data_i & dorl_ecc_tbl_pkg::EncRows[row]);
    end
  end

  assign code_o = {check, data_i};

endmodule
