module dorl_secded_fix #(
    parameter  int unsigned DataWidth   = dorl_pkg::TagEntryW,
    localparam int unsigned HammingBits = dorl_secded_pkg::hamming_bits(DataWidth),
    localparam int unsigned CheckWidth  = HammingBits + 1
) (
    input  logic [ DataWidth-1:0] data_i,
    input  logic [CheckWidth-1:0] check_i,
    input  logic [CheckWidth-1:0] syndrome_i,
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

  localparam int unsigned LowBits = HammingBits / 2;
  localparam int unsigned HighBits = HammingBits - LowBits;

  // the parity of the whole syndrome equals the parity of every received bit
  logic [HammingBits-1:0] hamming;
  logic odd;
  logic [(1 << LowBits)-1:0] low_hot;
  logic [(1 << HighBits)-1:0] high_hot;
  logic [DataWidth-1:0] data_flip;
  logic [CheckWidth-1:0] check_flip;

  assign hamming = syndrome_i[HammingBits-1:0];
  assign odd = ^syndrome_i;

  // the column compares share a predecode of each half of the syndrome
  always_comb begin
    for (int unsigned value = 0; value < (1 << LowBits); value++) begin
      low_hot[value] = odd && (hamming[LowBits-1:0] == LowBits'(value));
    end
    for (int unsigned value = 0; value < (1 << HighBits); value++) begin
      high_hot[value] = hamming[HammingBits-1:LowBits] == HighBits'(value);
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < DataWidth; index++) begin
      data_flip[index] = high_hot[Columns[index][HammingBits-1:LowBits]]
          && low_hot[Columns[index][LowBits-1:0]];
    end
    for (int unsigned row = 0; row < HammingBits; row++) begin
      check_flip[row] = odd && (hamming == HammingBits'(1 << row));
    end
    check_flip[HammingBits] = odd && (hamming == '0);
  end

  assign data_o  = data_i ^ data_flip;
  assign check_o = check_i ^ check_flip;
  assign err_o   = syndrome_i != '0;
  assign ue_o    = (!odd && (hamming != '0)) || (odd && (hamming > LastColumn));

endmodule
