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

  typedef logic [DataWidth-1:0][HammingBits-1:0] columns_t;

  function automatic columns_t data_columns();
    columns_t columns;
    for (int unsigned index = 0; index < DataWidth; index++) begin
      columns[index] = HammingBits'(dorl_secded_pkg::data_column(index));
    end
    return columns;
  endfunction

  localparam columns_t Columns = data_columns();
  localparam logic [HammingBits-1:0] LastColumn = HammingBits'(DataWidth + HammingBits);

  // the overall parity is taken straight from the received bits, off the syndrome path
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CheckWidth-1:0] expected;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HammingBits-1:0] syndrome;
  logic odd;
  logic [DataWidth-1:0] data_flip;
  logic [CheckWidth-1:0] check_flip;

  dorl_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i (data_i),
      .check_o(expected)
  );

  assign syndrome = expected[HammingBits-1:0] ^ check_i[HammingBits-1:0];
  assign odd = ^{data_i, check_i};

  // a single error leaves odd parity and names its own column
  always_comb begin
    for (int unsigned index = 0; index < DataWidth; index++) begin
      data_flip[index] = odd && (syndrome == Columns[index]);
    end
    for (int unsigned row = 0; row < HammingBits; row++) begin
      check_flip[row] = odd && (syndrome == HammingBits'(1 << row));
    end
    check_flip[HammingBits] = odd && (syndrome == '0);
  end

  assign data_o  = data_i ^ data_flip;
  assign check_o = check_i ^ check_flip;
  assign err_o   = odd || (syndrome != '0);

  // the columns of a single error fill 1 to LastColumn without a gap
  assign ue_o    = (!odd && (syndrome != '0)) || (odd && (syndrome > LastColumn));

endmodule
