package dorl_secded_pkg;

  // smallest number of hamming bits for a data width
  function automatic int unsigned hamming_bits(int unsigned data_width);
    int unsigned bits;
    bits = 1;
    while ((2 ** bits) < data_width + bits + 1) begin
      bits++;
    end
    return bits;
  endfunction

  // column of a data bit: the integers from 3 up that are not powers of two, in order
  function automatic int unsigned data_column(int unsigned index);
    int unsigned column;
    int unsigned seen;
    column = 2;
    seen   = 0;
    do begin
      column++;
      if ((column & (column - 1)) != 0) begin
        seen++;
      end
    end while (seen <= index);
    return column;
  endfunction

  // check bits of a constant word, formed as the encoder forms them
  function automatic logic [7:0] check_of(logic [63:0] data, int unsigned data_width);
    logic [7:0] check;
    int unsigned bits;
    bits  = hamming_bits(data_width);
    check = '0;
    for (int unsigned index = 0; index < data_width; index++) begin
      int unsigned column;
      column = data_column(index);
      if (data[index]) begin
        for (int unsigned row = 0; row < bits; row++) begin
          check[row] ^= column[row];
        end
        check[bits] ^= !(^column);
      end
    end
    return check;
  endfunction

endpackage
