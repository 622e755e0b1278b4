`include "dorl_assert.svh"

module dorl_data_evt
  import dorl_pkg::*;
#(
    parameter int unsigned InflightMax = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic take_i,
    output logic room_o,

    input logic rd_done_i,
    input data_evt_t rd_evt_i,
    input logic [WayW-1:0] rd_way_i,
    input logic wr_done_i,
    input data_evt_t wr_evt_i,
    input logic [WayW-1:0] wr_way_i,

    input logic err_i,
    input err_evt_t err_evt_i,
    input line_addr_t err_addr_i,

    output logic devt_valid_o,
    output data_evt_t devt_o,
    output logic [WayW-1:0] devt_way_o,

    output logic data_err_valid_o,
    output err_evt_t data_err_o,
    output line_addr_t data_err_addr_o
);

  localparam int unsigned InflightW = $clog2(InflightMax + 1);

  typedef struct packed {
    data_evt_t evt;
    logic [WayW-1:0] way;
  } done_evt_t;

  logic [1:0] req;
  logic [1:0] gnt;
  logic sel;
  logic pop;
  done_evt_t head[2];
  logic [1:0] fifo_ready;
  logic [InflightW-1:0] rd_count_unused;
  logic [InflightW-1:0] wr_count_unused;
  logic [InflightW-1:0] inflight_q;
  logic devt_valid_q;
  done_evt_t devt_q;
  logic err_valid_q;
  err_evt_t err_q;
  line_addr_t err_addr_q;
  logic unused_checks;

  // reads complete at the array output and writes at their last word
  dorl_fifo #(
      .Depth(InflightMax),
      .T(done_evt_t)
  ) u_rd_done (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(rd_done_i),
      .push_ready_o(fifo_ready[0]),
      .push_data_i('{evt: rd_evt_i, way: rd_way_i}),
      .pop_valid_o(req[0]),
      .pop_ready_i(gnt[0]),
      .pop_data_o(head[0]),
      .count_o(rd_count_unused)
  );

  dorl_fifo #(
      .Depth(InflightMax),
      .T(done_evt_t)
  ) u_wr_done (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(wr_done_i),
      .push_ready_o(fifo_ready[1]),
      .push_data_i('{evt: wr_evt_i, way: wr_way_i}),
      .pop_valid_o(req[1]),
      .pop_ready_i(gnt[1]),
      .pop_data_o(head[1]),
      .count_o(wr_count_unused)
  );

  dorl_rr_arb #(
      .N(2)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(req),
      .advance_i(1'b1),
      .gnt_o(gnt),
      .idx_o(sel),
      .valid_o(pop)
  );

  // The event leaves through its own register, because the trackers and the set-op slots
  // decode its tracker number before they store it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      devt_valid_q <= 1'b0;
      devt_q <= '0;
    end else begin
      devt_valid_q <= pop;
      if (pop) begin
        devt_q <= head[sel];
      end
    end
  end

  assign devt_valid_o = devt_valid_q;
  assign devt_o = devt_q.evt;
  assign devt_way_o = devt_q.way;

  // ops accepted and not yet popped, which bounds both completion queues
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(take_i) - InflightW'(pop);
    end
  end

  assign room_o = (inflight_q != InflightW'(InflightMax));

  // error events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
      err_addr_q <= '0;
    end else begin
      err_valid_q <= err_i;
      if (err_i) begin
        err_q <= err_evt_i;
        err_addr_q <= err_addr_i;
      end
    end
  end

  assign data_err_valid_o = err_valid_q;
  assign data_err_o = err_q;
  assign data_err_addr_o = err_addr_q;

  // read only by assertions
  assign unused_checks = ^{fifo_ready, rd_count_unused, wr_count_unused};

  `DORL_ASSERT(inflight_range, inflight_q <= InflightW'(InflightMax))
  `DORL_ASSERT(take_has_room, take_i |-> room_o)
  `DORL_ASSERT(rd_done_room, rd_done_i |-> fifo_ready[0])
  `DORL_ASSERT(wr_done_room, wr_done_i |-> fifo_ready[1])
  `DORL_ASSERT(error_known, data_err_valid_o |-> !$isunknown(data_err_o))
  `DORL_ASSERT_KNOWN(devt_valid_known, devt_valid_o)
  `DORL_ASSERT_KNOWN(data_err_valid_known, data_err_valid_o)

endmodule
