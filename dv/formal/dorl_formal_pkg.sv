package dorl_formal_pkg;
  import dorl_pkg::*;

  typedef tag_code_t [NumWays-1:0] tag_row_t;

  // one tag in two valid or pending ways of a row
  function automatic logic tag_twice(tag_row_t row);
    logic twice;
    twice = 1'b0;
    for (int a = 0; a < NumWays; a++) begin
      for (int b = a + 1; b < NumWays; b++) begin
        if (row[a].entry.state inside {TagValid, TagPending} &&
            row[b].entry.state inside {TagValid, TagPending} &&
            row[a].entry.tag == row[b].entry.tag) begin
          twice = 1'b1;
        end
      end
    end
    return twice;
  endfunction

endpackage
