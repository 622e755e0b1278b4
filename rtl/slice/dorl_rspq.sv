`include "dorl_assert.svh"

module dorl_rspq
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic drsp_valid_i,
    input line_rsp_t drsp_i,
    input logic crsp_valid_i,
    input line_rsp_t crsp_i,
    output logic crsp_ready_o,
    input logic lrsp_valid_i,
    input line_rsp_t lrsp_i,
    output logic lrsp_ready_o,

    output logic [NumPorts-1:0] rsp_valid_o,
    output line_rsp_t [NumPorts-1:0] rsp_o,
    input logic [NumPorts-1:0] rsp_ready_i,
    output logic [NumPorts-1:0] rsp_free_o,

    output logic [NumPorts-1:0] grant_sent_o,
    output trk_id_t [NumPorts-1:0] grant_sent_trk_o
);

  localparam int unsigned CountW = $clog2(RspqDepth + 2);

  // inputs of the tracker and the line buffer
  logic crsp_valid;
  line_rsp_t crsp;
  logic lrsp_valid;
  line_rsp_t lrsp;

  // write slot
  logic [NumPorts-1:0] room;
  logic crsp_ok;
  logic lrsp_ok;
  logic crsp_take;
  logic lrsp_take;
  logic lrsp_first_q;
  logic push;
  line_rsp_t push_data;

  // output registers
  logic [NumPorts-1:0] out_valid_q;
  line_rsp_t [NumPorts-1:0] out_q;
  trk_id_t [NumPorts-1:0] out_trk_q;
  logic [NumPorts-1:0] out_free;
  logic [NumPorts-1:0] sent_q;
  trk_id_t [NumPorts-1:0] sent_trk_q;

  // per-port queues
  logic [NumPorts-1:0] push_hit;
  logic [NumPorts-1:0] queue_empty;
  logic [NumPorts-1:0] pop;
  logic [NumPorts-1:0] free_q;

  dorl_rspq_in #(
      .KeepData(1'b0)
  ) u_crsp_in (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(crsp_valid_i),
      .in_i(crsp_i),
      .in_ready_o(crsp_ready_o),
      .out_valid_o(crsp_valid),
      .out_o(crsp),
      .out_take_i(crsp_take)
  );

  dorl_rspq_in #(
      .KeepData(1'b1)
  ) u_lrsp_in (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(lrsp_valid_i),
      .in_i(lrsp_i),
      .in_ready_o(lrsp_ready_o),
      .out_valid_o(lrsp_valid),
      .out_o(lrsp),
      .out_take_i(lrsp_take)
  );

  // The slice takes one response per cycle. A data response cannot wait, so it always gets the
  // slot, and control and line-buffer responses alternate in the remaining cycles.
  assign crsp_ok = crsp_valid && !drsp_valid_i && room[crsp.port];
  assign lrsp_ok = lrsp_valid && !drsp_valid_i && room[lrsp.port];
  assign crsp_take = crsp_ok && !(lrsp_ok && lrsp_first_q);
  assign lrsp_take = lrsp_ok && !(crsp_ok && !lrsp_first_q);
  assign push = drsp_valid_i || crsp_take || lrsp_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lrsp_first_q <= 1'b0;
    end else if (crsp_ok && lrsp_ok) begin
      lrsp_first_q <= !lrsp_first_q;
    end
  end

  // A control response carries no data, so the data field is an AND-OR of the other two, and
  // it is zero for a control response.
  always_comb begin
    if (drsp_valid_i) begin
      push_data = drsp_i;
    end else if (crsp_take) begin
      push_data = crsp;
    end else begin
      push_data = lrsp;
    end
    push_data.data = ({$bits(code_line_t) {drsp_valid_i}} & drsp_i.data) |
        ({$bits(code_line_t) {lrsp_take}} & lrsp.data);
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic [CountW-1:0] count;
    logic head_valid;
    logic queue_we;
    logic direct;
    line_rsp_t head_data;
    line_rsp_t out_d;

    // A response for a port whose queue is empty goes straight into the output register when that
    // register is free or leaves in the same cycle, to keep the RAM write-to-read cycles off the
    // hit latency.
    assign push_hit[p] = push && (push_data.port == PortW'(p));
    assign queue_empty[p] = (count == '0);
    assign pop[p] = out_valid_q[p] && rsp_ready_i[p];
    assign out_free[p] = !out_valid_q[p] || rsp_ready_i[p];
    assign direct = push_hit[p] && queue_empty[p] && out_free[p];
    assign queue_we = push_hit[p] && !direct;

    dorl_ram_queue #(
        .Depth(RspqDepth),
        .T(line_rsp_t),
        .Kind(6)
    ) u_queue (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .push_valid_i(queue_we),
        .push_ready_o(room[p]),
        .push_data_i(push_data),
        .pop_valid_o(head_valid),
        .pop_ready_i(out_free[p]),
        .pop_data_o(head_data),
        .count_o(count)
    );

    // output register
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q[p] <= 1'b0;
      end else if (out_free[p]) begin
        out_valid_q[p] <= head_valid || direct;
      end
    end

    // A grant carries its tracker number in the txn field up to here. The number is kept beside
    // the output register, and only the generation in the top bit leaves.
    always_comb begin
      out_d = head_valid ? head_data : push_data;
      if (out_d.kind == RspGrant) begin
        out_d.txn[TxnW-2:0] = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (out_free[p]) begin
        out_q[p] <= out_d;
        out_trk_q[p] <= head_valid ? trk_id_t'(head_data.txn) : trk_id_t'(push_data.txn);
      end
    end

    // grant sent, toward the reservation time-out
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sent_q[p] <= 1'b0;
        sent_trk_q[p] <= '0;
      end else begin
        sent_q[p] <= pop[p] && out_q[p].kind == RspGrant;
        sent_trk_q[p] <= out_trk_q[p];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        free_q[p] <= 1'b0;
      end else begin
        free_q[p] <= pop[p];
      end
    end

    `DORL_ASSERT(no_overflow, queue_we |-> room[p])
    `DORL_ASSERT(drsp_has_room, drsp_valid_i && (drsp_i.port == PortW'(p)) |-> room[p])
    `DORL_ASSERT(rsp_held, rsp_valid_o[p] && !rsp_ready_i[p] |=> rsp_valid_o[p])
    `DORL_ASSERT(rsp_stable, rsp_valid_o[p] && !rsp_ready_i[p] |=> $stable(rsp_o[p]))
    `DORL_ASSERT(rsp_on_own_port, rsp_valid_o[p] |-> rsp_o[p].port == PortW'(p))
    `DORL_ASSERT(take_needs_valid, rsp_ready_i[p] |-> rsp_valid_o[p])
    `DORL_ASSERT(count_range, 32'(count) <= RspqDepth + 1)
    `DORL_ASSERT(direct_only_when_idle, direct |-> !head_valid)
    `DORL_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o[p])
  end

  assign rsp_valid_o = out_valid_q;
  assign rsp_o = out_q;
  assign rsp_free_o = free_q;
  assign grant_sent_o = sent_q;
  assign grant_sent_trk_o = sent_trk_q;

  // a grant's txn field holds a tracker number below its generation bit inside the slice
  if (TxnW - 1 < TrkW) begin : gen_txn_check
    $error("TxnW must hold a tracker number below the generation bit");
  end

  `DORL_ASSERT(one_push, $onehot0(push_hit))
  `DORL_ASSERT_KNOWN(crsp_ready_known, crsp_ready_o)
  `DORL_ASSERT_KNOWN(lrsp_ready_known, lrsp_ready_o)
  `DORL_ASSERT_KNOWN(grant_sent_known, grant_sent_o)

endmodule
