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
    output logic [NumPorts-1:0] rsp_free_o
);

  localparam int unsigned CountW = $clog2(RspqDepth + 2);
  localparam int unsigned RspW = $bits(line_rsp_t);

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

  // bypass register
  logic byp_valid_q;
  line_rsp_t byp_q;
  logic byp_take;
  logic byp_pop;
  logic [NumPorts-1:0] byp_sel;
  logic [NumPorts-1:0] byp_sel_d;
  logic [NumPorts-1:0] byp_sel_q;
  logic [NumPorts-1:0] ram_sel_q;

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

  // A response for an idle port skips its queue RAM through the one shared bypass register, to
  // keep the write-to-read cycle of the RAM off the hit latency.
  assign byp_sel  = byp_sel_q;

  assign byp_pop  = |(byp_sel & rsp_ready_i);
  assign byp_take = push && queue_empty[push_data.port] && (!byp_valid_q || byp_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byp_valid_q <= 1'b0;
    end else if (byp_take) begin
      byp_valid_q <= 1'b1;
    end else if (byp_pop) begin
      byp_valid_q <= 1'b0;
    end
  end

  // The port selects are kept as two registered one-hot sets, so that each output bit is one
  // AND-OR of the bypass and RAM data.
  always_comb begin
    byp_sel_d = byp_sel_q;
    if (byp_take) begin
      byp_sel_d = '0;
      byp_sel_d[push_data.port] = 1'b1;
    end else if (byp_pop) begin
      byp_sel_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      byp_sel_q <= '0;
      ram_sel_q <= '1;
    end else begin
      byp_sel_q <= byp_sel_d;
      ram_sel_q <= ~byp_sel_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (byp_take) begin
      byp_q <= push_data;
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic [CountW-1:0] count;
    logic head_valid;
    logic head_ready;
    logic queue_we;
    line_rsp_t head_data;

    assign push_hit[p] = push && (push_data.port == PortW'(p));
    assign queue_empty[p] = (count == '0);
    assign pop[p] = rsp_valid_o[p] && rsp_ready_i[p];
    assign head_ready = rsp_ready_i[p] && !byp_sel[p];
    assign queue_we = push_hit[p] && !byp_take;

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
        .pop_ready_i(head_ready),
        .pop_data_o(head_data),
        .count_o(count)
    );

    // the bypass entry is always older than anything queued for its port
    assign rsp_valid_o[p] = byp_sel[p] || head_valid;
    assign rsp_o[p] = line_rsp_t'(({RspW{byp_sel_q[p]}} & byp_q) | ({RspW{ram_sel_q[p]}} & head_data));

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
    `DORL_ASSERT(count_range, 32'(count) <= RspqDepth + 1)
    `DORL_ASSERT(bypass_only_when_idle, byp_take && push_hit[p] |-> queue_empty[p])
    `DORL_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o[p])
  end

  assign rsp_free_o = free_q;

  `DORL_ASSERT(byp_one_port, $onehot0(byp_sel))
  `DORL_ASSERT(byp_sel_matches, byp_sel == ({NumPorts{byp_valid_q}} & (NumPorts'(1) << byp_q.port)))
  `DORL_ASSERT(sel_complement, ram_sel_q == ~byp_sel_q)
  `DORL_ASSERT(one_push, $onehot0(push_hit))
  `DORL_ASSERT(byp_free_on_take, byp_take |-> !byp_valid_q || byp_pop)
  `DORL_ASSERT_KNOWN(crsp_ready_known, crsp_ready_o)
  `DORL_ASSERT_KNOWN(lrsp_ready_known, lrsp_ready_o)

endmodule
