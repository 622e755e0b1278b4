module dorl_fifo_cover #(
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [CountW-1:0] count_o
);

  cov_full: cover property (@(posedge clk_i) disable iff (!rst_ni) count_o == CountW'(Depth));

endmodule
