module dorl_tag_check
  import dorl_pkg::*;
#(
    parameter int unsigned Width = 32,
    parameter int unsigned Kind  = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic req_i,
    input logic we_i,
    input logic [Width-1:0] wdata_i
);

  // the tag array is the one RAM of kind 2, one row of NumWays codes per set
  localparam int unsigned TagKind = 2;

  if (Kind == TagKind && Width == NumWays * TagCodeW) begin : gen_tag
    typedef tag_code_t [NumWays-1:0] tag_row_t;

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

    tag_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_i && we_i) || !tag_twice(
        tag_row_t'(wdata_i)
    ))
    else $error("tag row written with one tag in two valid or pending ways");
  end

endmodule
