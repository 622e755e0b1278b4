module dorl_secded_dec #(
    parameter  int unsigned DataWidth   = dorl_pkg::TagEntryW,
    localparam int unsigned HammingBits = dorl_secded_pkg::hamming_bits(DataWidth),
    localparam int unsigned CheckWidth  = HammingBits + 1
) (
    input  logic [ DataWidth-1:0] data_i,
    input  logic [CheckWidth-1:0] check_i,
    output logic [ DataWidth-1:0] data_o,
    output logic [CheckWidth-1:0] check_o,
    output logic                  err_o,
    output logic                  ue_o
);

  // syndrome, then the fix stage of the tag pipeline
  logic [CheckWidth-1:0] expected;
  logic [CheckWidth-1:0] syndrome;

  dorl_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i (data_i),
      .check_o(expected)
  );

  assign syndrome = expected ^ check_i;

  dorl_secded_fix #(
      .DataWidth(DataWidth)
  ) u_fix (
      .data_i    (data_i),
      .check_i   (check_i),
      .syndrome_i(syndrome),
      .data_o    (data_o),
      .check_o   (check_o),
      .err_o     (err_o),
      .ue_o      (ue_o)
  );

endmodule
