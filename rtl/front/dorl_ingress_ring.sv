`include "dorl_assert.svh"

module dorl_ingress_ring
  import dorl_pkg::*;
#(
    parameter int unsigned NumLinkCauses = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0] ring_req_valid_i,
    input ring_req_hdr_t [NumPorts-1:0] ring_req_hdr_i,
    input logic [NumPorts-1:0][LineBits-1:0] ring_req_data_i,
    output logic [NumPorts-1:0] ring_req_crd_o,

    output logic [NumPorts-1:0] ring_rsp_valid_o,
    output ring_rsp_hdr_t [NumPorts-1:0] ring_rsp_hdr_o,
    output logic [NumPorts-1:0][LineBits-1:0] ring_rsp_data_o,
    input logic [NumPorts-1:0] ring_rsp_crd_i,

    output logic [NumPorts-1:0] req_valid_o,
    output line_req_t [NumPorts-1:0] req_o,
    input logic [NumPorts-1:0] req_ready_i,

    input logic [NumPorts-1:0] rsp_valid_i,
    input line_rsp_t [NumPorts-1:0] rsp_i,
    output logic [NumPorts-1:0] rsp_ready_o,

    output logic [NumPorts-1:0][NumLinkCauses-1:0] link_err_o,

    input logic [PartW:0] part_count_i,
    input logic init_done_i
);

  line_req_t [NumPorts-1:0] port_req;
  logic [NumPorts-1:0][PortW-1:0] unused_port;

  // The four ports are one layout block, so the port number of a request is
  // filled in here rather than inside the port.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    dorl_ingress_ring_port u_port (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .ring_req_valid_i(ring_req_valid_i[p]),
        .ring_req_hdr_i(ring_req_hdr_i[p]),
        .ring_req_data_i(ring_req_data_i[p]),
        .ring_req_crd_o(ring_req_crd_o[p]),
        .ring_rsp_valid_o(ring_rsp_valid_o[p]),
        .ring_rsp_hdr_o(ring_rsp_hdr_o[p]),
        .ring_rsp_data_o(ring_rsp_data_o[p]),
        .ring_rsp_crd_i(ring_rsp_crd_i[p]),
        .req_valid_o(req_valid_o[p]),
        .req_o(port_req[p]),
        .req_ready_i(req_ready_i[p]),
        .rsp_valid_i(rsp_valid_i[p]),
        .rsp_i(rsp_i[p]),
        .rsp_ready_o(rsp_ready_o[p]),
        .link_err_o(link_err_o[p]),
        .part_count_i(part_count_i),
        .init_done_i(init_done_i)
    );

    line_req_t req;

    always_comb begin
      req = port_req[p];
      req.port = PortW'(p);
    end

    assign req_o[p] = req;
    assign unused_port[p] = port_req[p].port;

    `DORL_ASSERT(rsp_for_port, rsp_valid_i[p] |-> (32'(rsp_i[p].port) == p))
  end

  if (NumLinkCauses != 4) begin : gen_cause_check
    $error("the ring ingress reports four link error causes");
  end

  `DORL_ASSERT_KNOWN(init_done_known, init_done_i)

endmodule
