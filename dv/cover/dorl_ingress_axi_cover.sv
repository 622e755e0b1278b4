module dorl_ingress_axi_cover
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumPorts-1:0] sub_awvalid_i,
    input logic [NumPorts-1:0] sub_awready_o,
    input logic [NumPorts-1:0][1:0] sub_awburst_i,
    input logic [NumPorts-1:0] sub_wvalid_i,
    input logic [NumPorts-1:0] sub_wready_o,
    input logic [NumPorts-1:0] sub_bvalid_o,
    input logic [NumPorts-1:0] sub_bready_i,
    input logic [NumPorts-1:0][1:0] sub_bresp_o,
    input logic [NumPorts-1:0] sub_arvalid_i,
    input logic [NumPorts-1:0] sub_arready_o,
    input logic [NumPorts-1:0][1:0] sub_arburst_i,
    input logic [NumPorts-1:0] sub_rvalid_o,
    input logic [NumPorts-1:0] sub_rready_i,
    input logic [NumPorts-1:0][1:0] sub_rresp_o,
    input logic [NumPorts-1:0] sub_ruser_o
);

  logic [NumPorts-1:0] aw_take;
  logic [NumPorts-1:0] ar_take;
  logic [NumPorts-1:0] b_take;
  logic [NumPorts-1:0] r_take;
  logic [2:0] aw_burst;
  logic [2:0] ar_burst;
  logic [3:0] b_status;
  logic [3:0] r_status;
  logic r_poison;

  assign aw_take = sub_awvalid_i & sub_awready_o;
  assign ar_take = sub_arvalid_i & sub_arready_o;
  assign b_take = sub_bvalid_o & sub_bready_i;
  assign r_take = sub_rvalid_o & sub_rready_i;

  always_comb begin
    aw_burst = '0;
    ar_burst = '0;
    b_status = '0;
    r_status = '0;
    r_poison = 1'b0;
    for (int p = 0; p < NumPorts; p++) begin
      if (aw_take[p] && sub_awburst_i[p] != 2'b11) aw_burst[sub_awburst_i[p]] = 1'b1;
      if (ar_take[p] && sub_arburst_i[p] != 2'b11) ar_burst[sub_arburst_i[p]] = 1'b1;
      if (b_take[p]) b_status[sub_bresp_o[p]] = 1'b1;
      if (r_take[p]) r_status[sub_rresp_o[p]] = 1'b1;
      if (r_take[p] && sub_rresp_o[p] == AxiSlvErr && sub_ruser_o[p]) r_poison = 1'b1;
    end
  end

  cov_aw_fixed: cover property (@(posedge clk_i) disable iff (!rst_ni) aw_burst[BurstFixed]);
  cov_aw_incr: cover property (@(posedge clk_i) disable iff (!rst_ni) aw_burst[BurstIncr]);
  cov_aw_wrap: cover property (@(posedge clk_i) disable iff (!rst_ni) aw_burst[BurstWrap]);
  cov_ar_fixed: cover property (@(posedge clk_i) disable iff (!rst_ni) ar_burst[BurstFixed]);
  cov_ar_incr: cover property (@(posedge clk_i) disable iff (!rst_ni) ar_burst[BurstIncr]);
  cov_ar_wrap: cover property (@(posedge clk_i) disable iff (!rst_ni) ar_burst[BurstWrap]);

  cov_b_okay: cover property (@(posedge clk_i) disable iff (!rst_ni) b_status[AxiOkay]);
  cov_b_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni) b_status[AxiSlvErr]);
  cov_b_decerr: cover property (@(posedge clk_i) disable iff (!rst_ni) b_status[AxiDecErr]);
  cov_r_okay: cover property (@(posedge clk_i) disable iff (!rst_ni) r_status[AxiOkay]);
  cov_r_slverr_poison: cover property (@(posedge clk_i) disable iff (!rst_ni) r_poison);
  cov_r_slverr_refused: cover property (@(posedge clk_i) disable iff (!rst_ni) r_status[AxiSlvErr] && !r_poison);

  cov_awready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) |(sub_awvalid_i & ~sub_awready_o));
  cov_wready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) |(sub_wvalid_i & ~sub_wready_o));
  cov_arready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) |(sub_arvalid_i & ~sub_arready_o));
  cov_bready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) |(sub_bvalid_o & ~sub_bready_i));
  cov_rready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) |(sub_rvalid_o & ~sub_rready_i));

endmodule
