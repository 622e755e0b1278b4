module dorl_rsv_cover
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic rsv_timeout_o
);

  cov_rsv_timeout: cover property (@(posedge clk_i) disable iff (!rst_ni) rsv_timeout_o);

endmodule
