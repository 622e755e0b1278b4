module dorl_ecc_syn
  import dorl_pkg::*;
(
    input  logic     [CodeBits-1:0] code_i,
    output ecc_syn_t                syn_o,
    output logic                    zero_o
);

  localparam int unsigned BchBits = dorl_ecc_tbl_pkg::BchBits;

  logic [BchBits-1:0] bch_bits;

  assign bch_bits = code_i[BchBits-1:0];

  always_comb begin
    for (int unsigned row = 0; row < dorl_ecc_tbl_pkg::GfBits; row++) begin
      syn_o.s1[row] = ^(bch_bits & dorl_ecc_tbl_pkg::SynS1Rows[row]);
      syn_o.s3[row] = ^(bch_bits & dorl_ecc_tbl_pkg::SynS3Rows[row]);
    end
    syn_o.parity = ^code_i;
  end

  assign zero_o = (syn_o == '0);

endmodule
