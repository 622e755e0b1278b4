module dorl_secded_enc #(
    parameter  int unsigned DataWidth   = dorl_pkg::TagEntryW,
    localparam int unsigned HammingBits = dorl_secded_pkg::hamming_bits(DataWidth),
    localparam int unsigned CheckWidth  = HammingBits + 1
) (
    input  logic [ DataWidth-1:0] data_i,
    output logic [CheckWidth-1:0] check_o
);

  typedef logic [CheckWidth-1:0][DataWidth-1:0] row_masks_t;

  // hamming rows, then the overall parity row folded onto the data bits
  function automatic row_masks_t row_masks();
    row_masks_t masks;
    masks = '0;
    for (int unsigned index = 0; index < DataWidth; index++) begin
      int unsigned column;
      column = dorl_secded_pkg::data_column(index);
      for (int unsigned row = 0; row < HammingBits; row++) begin
        masks[row][index] = column[row];
      end
      masks[HammingBits][index] = !(^column);
    end
    return masks;
  endfunction

  localparam row_masks_t RowMasks = row_masks();

  if (DataWidth == dorl_pkg::TagEntryW && CheckWidth != dorl_pkg::TagEccW) begin : g_width_check
    $error("check width does not match TagEccW");
  end

  always_comb begin
    for (int unsigned row = 0; row < CheckWidth; row++) begin
      check_o[row] = ^(data_i & RowMasks[row]);
    end
  end

endmodule
