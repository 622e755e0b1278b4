module dorl_ingress_ring_cover
  import dorl_pkg::*;
#(
    parameter int unsigned NumLinkCauses = 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumPorts-1:0] ring_req_valid_i,
    input ring_req_hdr_t [NumPorts-1:0] ring_req_hdr_i,
    input logic [NumPorts-1:0] ring_req_crd_o,
    input logic [NumPorts-1:0] ring_rsp_valid_o,
    input ring_rsp_hdr_t [NumPorts-1:0] ring_rsp_hdr_o,
    input logic [NumPorts-1:0] ring_rsp_crd_i,
    input logic [NumPorts-1:0][NumLinkCauses-1:0] link_err_o,
    input logic [PartW:0] part_count_i
);

  // response flits by kind and status
  logic [NumPorts-1:0] data_ok;
  logic [NumPorts-1:0] data_poison;
  logic [NumPorts-1:0] comp_ok;
  logic [NumPorts-1:0] comp_err;
  logic [NumPorts-1:0] comp_mem_err;
  logic [NumPorts-1:0] retry;
  logic [NumPorts-1:0] grant;
  logic [NumPorts-1:0] bad_opcode;
  logic [NumPorts-1:0] bad_part;
  logic [NumPorts-1:0] no_retry;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      data_ok[p] = ring_rsp_valid_o[p] && ring_rsp_hdr_o[p].kind == RingRspData && !ring_rsp_hdr_o[p].poison;
      data_poison[p] = ring_rsp_valid_o[p] && ring_rsp_hdr_o[p].kind == RingRspData && ring_rsp_hdr_o[p].poison;
      comp_ok[p] = ring_rsp_valid_o[p] && ring_rsp_hdr_o[p].kind == RingRspComp &&
          ring_rsp_hdr_o[p].status == RingStsOk;
      comp_err[p] = ring_rsp_valid_o[p] && ring_rsp_hdr_o[p].kind == RingRspComp &&
          ring_rsp_hdr_o[p].status == RingStsErr;
      comp_mem_err[p] = ring_rsp_valid_o[p] && ring_rsp_hdr_o[p].kind == RingRspComp &&
          ring_rsp_hdr_o[p].status == RingStsMemErr;
      retry[p] = ring_rsp_valid_o[p] && ring_rsp_hdr_o[p].kind == RingRspRetry;
      grant[p] = ring_rsp_valid_o[p] && ring_rsp_hdr_o[p].kind == RingRspGrant;
      bad_opcode[p] = ring_req_valid_i[p] &&
          !(ring_req_hdr_i[p].opcode inside {[RingRead : RingInv]});
      bad_part[p] = ring_req_valid_i[p] && {1'b0, ring_req_hdr_i[p].part} >= part_count_i;
      no_retry[p] = ring_req_valid_i[p] && !ring_req_hdr_i[p].allow_retry;
    end
  end

  cov_data_ok: cover property (@(posedge clk_i) disable iff (!rst_ni) |data_ok);
  cov_data_poison: cover property (@(posedge clk_i) disable iff (!rst_ni) |data_poison);
  cov_comp_ok: cover property (@(posedge clk_i) disable iff (!rst_ni) |comp_ok);
  cov_comp_err: cover property (@(posedge clk_i) disable iff (!rst_ni) |comp_err);
  cov_comp_mem_err: cover property (@(posedge clk_i) disable iff (!rst_ni) |comp_mem_err);
  cov_retry: cover property (@(posedge clk_i) disable iff (!rst_ni) |retry);
  cov_grant: cover property (@(posedge clk_i) disable iff (!rst_ni) |grant);
  cov_bad_opcode: cover property (@(posedge clk_i) disable iff (!rst_ni) |bad_opcode);
  cov_bad_part: cover property (@(posedge clk_i) disable iff (!rst_ni) |bad_part);
  cov_no_retry: cover property (@(posedge clk_i) disable iff (!rst_ni) |no_retry);

  // link errors by cause
  logic [NumLinkCauses-1:0] cause;

  always_comb begin
    cause = '0;
    for (int p = 0; p < NumPorts; p++) begin
      cause |= link_err_o[p];
    end
  end

  cov_link_no_credit: cover property (@(posedge clk_i) disable iff (!rst_ni) cause[0]);
  cov_link_hdr_parity: cover property (@(posedge clk_i) disable iff (!rst_ni) cause[1]);
  cov_link_data_parity: cover property (@(posedge clk_i) disable iff (!rst_ni) cause[2]);
  cov_link_credit_overflow: cover property (@(posedge clk_i) disable iff (!rst_ni) cause[3]);

  // Credits are counted from reset. A request that loses its header to parity never gets a
  // response, so the count of requests in flight can run high after such errors.
  logic [NumPorts-1:0][7:0] req_credit_q;
  logic [NumPorts-1:0][7:0] rsp_credit_q;
  logic [NumPorts-1:0][15:0] inflight_q;
  logic [NumPorts-1:0] last_credit;
  logic [NumPorts-1:0] rsp_starved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_credit_q <= '0;
      rsp_credit_q <= '0;
      inflight_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        req_credit_q[p] <= req_credit_q[p] + 8'(ring_req_crd_o[p]) -
            8'(ring_req_valid_i[p] && req_credit_q[p] != '0);
        if (ring_rsp_crd_i[p] && !(rsp_credit_q[p] == 8'd8 && !ring_rsp_valid_o[p])) begin
          rsp_credit_q[p] <= rsp_credit_q[p] + 8'd1 - 8'(ring_rsp_valid_o[p]);
        end else begin
          rsp_credit_q[p] <= rsp_credit_q[p] - 8'(ring_rsp_valid_o[p]);
        end
        inflight_q[p] <= inflight_q[p] + 16'(ring_req_valid_i[p]) -
            16'(ring_rsp_valid_o[p] && ring_rsp_hdr_o[p].kind != RingRspGrant && inflight_q[p] != '0);
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      last_credit[p] = ring_req_valid_i[p] && req_credit_q[p] == 8'd1 && !ring_req_crd_o[p];
      rsp_starved[p] = rsp_credit_q[p] == '0 && inflight_q[p] != '0;
    end
  end

  cov_req_credit_empty: cover property (@(posedge clk_i) disable iff (!rst_ni) |last_credit);
  cov_rsp_credit_empty: cover property (@(posedge clk_i) disable iff (!rst_ni) |rsp_starved);

endmodule
