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

endpackage
