`include "dorl_assert.svh"

module dorl_ingress_axi
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0] sub_awvalid_i,
    output logic [NumPorts-1:0] sub_awready_o,
    input logic [NumPorts-1:0][SubIdW-1:0] sub_awid_i,
    input logic [NumPorts-1:0][AddrW-1:0] sub_awaddr_i,
    input logic [NumPorts-1:0][7:0] sub_awlen_i,
    input logic [NumPorts-1:0][2:0] sub_awsize_i,
    input logic [NumPorts-1:0][1:0] sub_awburst_i,
    input logic [NumPorts-1:0][AxUserW-1:0] sub_awuser_i,

    input logic [NumPorts-1:0] sub_wvalid_i,
    output logic [NumPorts-1:0] sub_wready_o,
    input logic [NumPorts-1:0][AxiDataW-1:0] sub_wdata_i,
    input logic [NumPorts-1:0][AxiStrbW-1:0] sub_wstrb_i,
    input logic [NumPorts-1:0] sub_wlast_i,
    input logic [NumPorts-1:0] sub_wuser_i,

    output logic [NumPorts-1:0] sub_bvalid_o,
    input logic [NumPorts-1:0] sub_bready_i,
    output logic [NumPorts-1:0][SubIdW-1:0] sub_bid_o,
    output logic [NumPorts-1:0][1:0] sub_bresp_o,

    input logic [NumPorts-1:0] sub_arvalid_i,
    output logic [NumPorts-1:0] sub_arready_o,
    input logic [NumPorts-1:0][SubIdW-1:0] sub_arid_i,
    input logic [NumPorts-1:0][AddrW-1:0] sub_araddr_i,
    input logic [NumPorts-1:0][7:0] sub_arlen_i,
    input logic [NumPorts-1:0][2:0] sub_arsize_i,
    input logic [NumPorts-1:0][1:0] sub_arburst_i,
    input logic [NumPorts-1:0][AxUserW-1:0] sub_aruser_i,

    output logic [NumPorts-1:0] sub_rvalid_o,
    input logic [NumPorts-1:0] sub_rready_i,
    output logic [NumPorts-1:0][SubIdW-1:0] sub_rid_o,
    output logic [NumPorts-1:0][AxiDataW-1:0] sub_rdata_o,
    output logic [NumPorts-1:0][1:0] sub_rresp_o,
    output logic [NumPorts-1:0] sub_rlast_o,
    output logic [NumPorts-1:0] sub_ruser_o,

    output logic [NumPorts-1:0] req_valid_o,
    output line_req_t [NumPorts-1:0] req_o,
    input logic [NumPorts-1:0] req_ready_i,

    input logic [NumPorts-1:0] rsp_valid_i,
    input line_rsp_t [NumPorts-1:0] rsp_i,
    output logic [NumPorts-1:0] rsp_ready_o,

    input logic [PartW:0] part_count_i,
    input logic init_done_i
);

  line_req_t [NumPorts-1:0] port_req;
  logic [NumPorts-1:0][PortW-1:0] unused_port;

  // The four ports are one layout block, so the port number of a request is
  // filled in here rather than inside the port.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    dorl_ingress_axi_port u_port (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .awvalid_i(sub_awvalid_i[p]),
        .awready_o(sub_awready_o[p]),
        .awid_i(sub_awid_i[p]),
        .awaddr_i(sub_awaddr_i[p]),
        .awlen_i(sub_awlen_i[p]),
        .awsize_i(sub_awsize_i[p]),
        .awburst_i(sub_awburst_i[p]),
        .awuser_i(sub_awuser_i[p]),
        .wvalid_i(sub_wvalid_i[p]),
        .wready_o(sub_wready_o[p]),
        .wdata_i(sub_wdata_i[p]),
        .wstrb_i(sub_wstrb_i[p]),
        .wlast_i(sub_wlast_i[p]),
        .wuser_i(sub_wuser_i[p]),
        .bvalid_o(sub_bvalid_o[p]),
        .bready_i(sub_bready_i[p]),
        .bid_o(sub_bid_o[p]),
        .bresp_o(sub_bresp_o[p]),
        .arvalid_i(sub_arvalid_i[p]),
        .arready_o(sub_arready_o[p]),
        .arid_i(sub_arid_i[p]),
        .araddr_i(sub_araddr_i[p]),
        .arlen_i(sub_arlen_i[p]),
        .arsize_i(sub_arsize_i[p]),
        .arburst_i(sub_arburst_i[p]),
        .aruser_i(sub_aruser_i[p]),
        .rvalid_o(sub_rvalid_o[p]),
        .rready_i(sub_rready_i[p]),
        .rid_o(sub_rid_o[p]),
        .rdata_o(sub_rdata_o[p]),
        .rresp_o(sub_rresp_o[p]),
        .rlast_o(sub_rlast_o[p]),
        .ruser_o(sub_ruser_o[p]),
        .req_valid_o(req_valid_o[p]),
        .req_o(port_req[p]),
        .req_ready_i(req_ready_i[p]),
        .rsp_valid_i(rsp_valid_i[p]),
        .rsp_i(rsp_i[p]),
        .rsp_ready_o(rsp_ready_o[p]),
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

    `DORL_ASSERT(rsp_for_port, rsp_valid_i[p] |-> 32'(rsp_i[p].port) == p)
  end

  `DORL_ASSERT_KNOWN(init_done_known, init_done_i)

endmodule
