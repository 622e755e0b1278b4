module dorl_core_cover
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumPorts-1:0] req_valid_i,
    input line_req_t [NumPorts-1:0] req_i,
    input logic [NumPorts-1:0] req_ready_o,
    input logic [NumPorts-1:0] rsp_valid_o,
    input line_rsp_t [NumPorts-1:0] rsp_o,
    input logic [NumPorts-1:0] rsp_ready_i,
    input logic [NumSlices-1:0] mem_awvalid_o,
    input logic [NumSlices-1:0] mem_awready_i,
    input logic [NumSlices-1:0] mem_wvalid_o,
    input logic [NumSlices-1:0] mem_wready_i,
    input logic [NumSlices-1:0] mem_bvalid_i,
    input logic [NumSlices-1:0] mem_bready_o,
    input logic [NumSlices-1:0][1:0] mem_bresp_i,
    input logic [NumSlices-1:0] mem_arvalid_o,
    input logic [NumSlices-1:0] mem_arready_i,
    input logic [NumSlices-1:0] mem_rvalid_i,
    input logic [NumSlices-1:0] mem_rready_o,
    input logic [NumSlices-1:0][1:0] mem_rresp_i,
    input logic [NumSlices-1:0] mem_ruser_i,
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pready_o,
    input logic apb_pslverr_o,
    input logic notice_valid_o,
    input logic notice_ready_i
);

  // responses by kind and status
  logic [NumPorts-1:0] rsp_take;
  logic [NumPorts-1:0] rsp_data;
  logic [NumPorts-1:0] rsp_data_poison;
  logic [NumPorts-1:0] rsp_comp_ok;
  logic [NumPorts-1:0] rsp_slverr;
  logic [NumPorts-1:0] rsp_decerr;
  logic [NumPorts-1:0] rsp_answer;
  logic [NumPorts-1:0] req_take;
  logic [NumPorts-1:0] req_stall;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      rsp_take[p] = rsp_valid_o[p] && rsp_ready_i[p];
      rsp_data[p] = rsp_take[p] && rsp_o[p].kind == RspData && rsp_o[p].status == StsOk && !rsp_o[p].poison;
      rsp_data_poison[p] = rsp_take[p] && rsp_o[p].kind == RspData && rsp_o[p].poison;
      rsp_comp_ok[p] = rsp_take[p] && rsp_o[p].kind == RspComp && rsp_o[p].status == StsOk;
      rsp_slverr[p] = rsp_take[p] && rsp_o[p].kind == RspComp && rsp_o[p].status == StsSlvErr;
      rsp_decerr[p] = rsp_take[p] && rsp_o[p].kind == RspComp && rsp_o[p].status == StsDecErr;
      rsp_answer[p] = rsp_take[p] && rsp_o[p].kind != RspGrant;
      req_take[p] = req_valid_i[p] && req_ready_o[p];
      req_stall[p] = req_valid_i[p] && !req_ready_o[p];
    end
  end

  cov_rsp_data_ok: cover property (@(posedge clk_i) disable iff (!rst_ni) |rsp_data);
  cov_rsp_data_poison: cover property (@(posedge clk_i) disable iff (!rst_ni) |rsp_data_poison);
  cov_rsp_comp_ok: cover property (@(posedge clk_i) disable iff (!rst_ni) |rsp_comp_ok);
  cov_rsp_comp_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni) |rsp_slverr);
  cov_rsp_comp_decerr: cover property (@(posedge clk_i) disable iff (!rst_ni) |rsp_decerr);
  cov_req_ready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) |req_stall);

  // memory port handshakes
  logic [NumSlices-1:0] fill_slverr;
  logic [NumSlices-1:0] fill_decerr;
  logic [NumSlices-1:0] fill_poison;
  logic [NumSlices-1:0] write_slverr;
  logic [NumSlices-1:0] write_decerr;

  always_comb begin
    for (int s = 0; s < NumSlices; s++) begin
      fill_slverr[s] = mem_rvalid_i[s] && mem_rready_o[s] && mem_rresp_i[s] == AxiSlvErr;
      fill_decerr[s] = mem_rvalid_i[s] && mem_rready_o[s] && mem_rresp_i[s] == AxiDecErr;
      fill_poison[s] = mem_rvalid_i[s] && mem_rready_o[s] && mem_ruser_i[s];
      write_slverr[s] = mem_bvalid_i[s] && mem_bready_o[s] && mem_bresp_i[s] == AxiSlvErr;
      write_decerr[s] = mem_bvalid_i[s] && mem_bready_o[s] && mem_bresp_i[s] == AxiDecErr;
    end
  end

  cov_mem_awready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) |(mem_awvalid_o & ~mem_awready_i));
  cov_mem_wready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) |(mem_wvalid_o & ~mem_wready_i));
  cov_mem_arready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) |(mem_arvalid_o & ~mem_arready_i));
  cov_mem_fill_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni) |fill_slverr);
  cov_mem_fill_decerr: cover property (@(posedge clk_i) disable iff (!rst_ni) |fill_decerr);
  cov_mem_fill_poison: cover property (@(posedge clk_i) disable iff (!rst_ni) |fill_poison);
  cov_mem_write_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni) |write_slverr);
  cov_mem_write_decerr: cover property (@(posedge clk_i) disable iff (!rst_ni) |write_decerr);
  cov_notice_ready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) notice_valid_o && !notice_ready_i);
  cov_apb_wait: cover property (@(posedge clk_i) disable iff (!rst_ni) apb_psel_i && apb_penable_i && !apb_pready_o);
  cov_apb_slverr: cover property (@(posedge clk_i) disable iff (!rst_ni) apb_pready_o && apb_pslverr_o);

  // Requests in flight are counted without reset, so the first edge of a reset still sees the
  // count of the traffic that the reset abandons.
  logic [15:0] inflight_q = '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + 16'($countones(req_take)) - 16'($countones(rsp_answer));
    end
  end

  cov_reset_mid_traffic: cover property (@(posedge clk_i) !rst_ni && inflight_q != '0);

endmodule
