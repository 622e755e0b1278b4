module dorl_trk_cover
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic stash_drop_o
);

  cov_stash_drop: cover property (@(posedge clk_i) disable iff (!rst_ni) stash_drop_o);

endmodule
