module dorl_retry_cover
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumPorts-1:0] req_valid_i,
    input line_req_t [NumPorts-1:0] req_i,
    input logic [NumPorts-1:0] req_ready_o,
    input logic [NumPorts-1:0] rsp_valid_o,
    input line_rsp_t [NumPorts-1:0] rsp_o,
    input logic [NumPorts-1:0] rsp_ready_i
);

  logic [NumPorts-1:0] retry;
  logic [NumPorts-1:0] grant;
  logic [NumPorts-1:0] resend;
  logic [NumPorts-1:0] refused;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      retry[p] = rsp_valid_o[p] && rsp_ready_i[p] && rsp_o[p].kind == RspRetry;
      grant[p] = rsp_valid_o[p] && rsp_ready_i[p] && rsp_o[p].kind == RspGrant;
      refused[p] = rsp_valid_o[p] && rsp_ready_i[p] && rsp_o[p].kind == RspComp && rsp_o[p].status == StsRefused;
      resend[p] = req_valid_i[p] && req_ready_o[p] && req_i[p].admit == AdmitReserved && req_i[p].op != OpRelease;
    end
  end

  cov_retry: cover property (@(posedge clk_i) disable iff (!rst_ni) |retry);
  cov_grant: cover property (@(posedge clk_i) disable iff (!rst_ni) |grant);
  cov_resend: cover property (@(posedge clk_i) disable iff (!rst_ni) |resend);
  cov_resend_refused: cover property (@(posedge clk_i) disable iff (!rst_ni) |refused);

  // the axi ingress takes every line response at once, so only the ring build holds one back
  cov_rsp_ready_low: cover property (@(posedge clk_i) disable iff (!rst_ni) |(rsp_valid_o & ~rsp_ready_i));

endmodule
