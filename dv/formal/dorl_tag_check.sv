module dorl_tag_check
  import dorl_pkg::*;
  import dorl_formal_pkg::*;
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
    tag_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(req_i && we_i) || !tag_twice(
        tag_row_t'(wdata_i)
    ))
    else $error("tag row written with one tag in two valid or pending ways");
  end

endmodule
