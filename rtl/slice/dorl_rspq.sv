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

  localparam int unsigned PtrW = $clog2(RspqDepth);
  localparam int unsigned CountW = $clog2(RspqDepth + 1);
  localparam int unsigned RspW = $bits(line_rsp_t);

  typedef logic [PtrW-1:0] ptr_t;

  function automatic ptr_t next_ptr(ptr_t ptr);
    return (32'(ptr) == RspqDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  logic [NumPorts-1:0] crsp_win;
  logic [NumPorts-1:0] lrsp_win;
  logic [NumPorts-1:0] free_q;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    logic drsp_hit;
    logic crsp_hit;
    logic lrsp_hit;
    logic room;
    logic lrsp_first_q;
    logic push;
    line_rsp_t push_data;

    ptr_t wr_ptr_q;
    ptr_t rd_ptr_q;
    logic [CountW-1:0] count_q;
    logic stage_valid_q;
    logic out_valid_q;
    line_rsp_t out_q;
    logic [RspW-1:0] ram_rdata;
    logic pop;
    logic out_free;
    logic stage_move;
    logic ram_re;
    logic bypass;
    logic ram_we;

    // one write slot per cycle, the data response always takes it
    assign drsp_hit = drsp_valid_i && (drsp_i.port == PortW'(p));
    assign crsp_hit = crsp_valid_i && (crsp_i.port == PortW'(p));
    assign lrsp_hit = lrsp_valid_i && (lrsp_i.port == PortW'(p));
    assign room = (count_q != CountW'(RspqDepth));

    assign crsp_win[p] = (crsp_i.port == PortW'(p)) && !drsp_hit && room &&
        !(lrsp_hit && lrsp_first_q);
    assign lrsp_win[p] = (lrsp_i.port == PortW'(p)) && !drsp_hit && room &&
        !(crsp_hit && !lrsp_first_q);

    assign push = drsp_hit || (crsp_hit && crsp_win[p]) || (lrsp_hit && lrsp_win[p]);

    always_comb begin
      if (drsp_hit) begin
        push_data = drsp_i;
      end else if (crsp_hit && crsp_win[p]) begin
        push_data = crsp_i;
      end else begin
        push_data = lrsp_i;
      end
    end

    // the loser of a contended slot goes first next time
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lrsp_first_q <= 1'b0;
      end else if (crsp_hit && lrsp_hit && !drsp_hit && room) begin
        lrsp_first_q <= !lrsp_first_q;
      end
    end

    // queue in RAM, then the RAM output stage, then the output register
    assign pop = out_valid_q && rsp_ready_i[p];
    assign out_free = !out_valid_q || pop;
    assign stage_move = stage_valid_q && out_free;
    assign ram_re = (count_q != '0) && (!stage_valid_q || stage_move);
    assign bypass = push && out_free && !stage_valid_q && (count_q == '0);
    assign ram_we = push && !bypass;

    dorl_ram_1r1w #(
        .Depth(RspqDepth),
        .Width(RspW),
        .Kind (6)
    ) u_ram (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(ram_we),
        .waddr_i(wr_ptr_q),
        .wdata_i(push_data),
        .re_i(ram_re),
        .raddr_i(rd_ptr_q),
        .rdata_o(ram_rdata)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
        count_q <= '0;
        stage_valid_q <= 1'b0;
        out_valid_q <= 1'b0;
      end else begin
        if (ram_we) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (ram_re) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
        count_q <= count_q + CountW'(ram_we) - CountW'(ram_re);

        if (ram_re) begin
          stage_valid_q <= 1'b1;
        end else if (stage_move) begin
          stage_valid_q <= 1'b0;
        end

        if (stage_move || bypass) begin
          out_valid_q <= 1'b1;
        end else if (pop) begin
          out_valid_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (stage_move) begin
        out_q <= line_rsp_t'(ram_rdata);
      end else if (bypass) begin
        out_q <= push_data;
      end
    end

    assign rsp_valid_o[p] = out_valid_q;
    assign rsp_o[p] = out_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        free_q[p] <= 1'b0;
      end else begin
        free_q[p] <= pop;
      end
    end

    `DORL_ASSERT(no_overflow, ram_we |-> room)
    `DORL_ASSERT(drsp_has_room, drsp_hit |-> room)
    `DORL_ASSERT(rsp_held, rsp_valid_o[p] && !rsp_ready_i[p] |=> rsp_valid_o[p])
    `DORL_ASSERT(rsp_stable, rsp_valid_o[p] && !rsp_ready_i[p] |=> $stable(rsp_o[p]))
    `DORL_ASSERT(rsp_on_own_port, rsp_valid_o[p] |-> rsp_o[p].port == PortW'(p))
    `DORL_ASSERT(count_range, count_q <= CountW'(RspqDepth))
    `DORL_ASSERT_KNOWN(rsp_valid_known, rsp_valid_o[p])
  end

  assign crsp_ready_o = |crsp_win;
  assign lrsp_ready_o = |lrsp_win;
  assign rsp_free_o   = free_q;

  `DORL_ASSERT(crsp_held, crsp_valid_i && !crsp_ready_o |=> crsp_valid_i && $stable(crsp_i))
  `DORL_ASSERT(lrsp_held, lrsp_valid_i && !lrsp_ready_o |=> lrsp_valid_i && $stable(lrsp_i))
  `DORL_ASSERT(crsp_one_port, $onehot0(crsp_win))
  `DORL_ASSERT(lrsp_one_port, $onehot0(lrsp_win))
  `DORL_ASSERT_KNOWN(crsp_ready_known, crsp_ready_o)
  `DORL_ASSERT_KNOWN(lrsp_ready_known, lrsp_ready_o)

endmodule
