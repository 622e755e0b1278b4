`include "dorl_assert.svh"

module dorl_stash
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic notice_valid_i,
    input notice_t notice_i,
    input logic stash_drop_i,

    output logic notice_valid_o,
    output notice_t notice_o,
    input logic notice_ready_i,

    output logic [31:0] stash_drop_count_o,
    output logic [31:0] notice_drop_count_o
);

  localparam int unsigned PtrW = $clog2(NoticeDepth);
  localparam int unsigned CountW = $clog2(NoticeDepth + 1);

  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic head_valid_q;
  logic push;
  logic read;
  logic queue_full;
  logic notice_lost;
  logic [31:0] stash_drop_q;
  logic [31:0] notice_drop_q;

  // Notice queue in RAM. The RAM output register is the head and holds while no read is made.
  // A notice that meets a full queue is lost even if the head leaves in the same cycle.
  assign queue_full = (32'(count_q) + 32'(head_valid_q)) == NoticeDepth;
  assign push = notice_valid_i && !queue_full;
  assign notice_lost = notice_valid_i && queue_full;
  assign read = (count_q != '0) && (!head_valid_q || notice_ready_i);

  dorl_ram_1r1w #(
      .Depth(NoticeDepth),
      .Width($bits(notice_t))
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(push),
      .waddr_i(wr_ptr_q),
      .wdata_i(notice_i),
      .re_i(read),
      .raddr_i(rd_ptr_q),
      .rdata_o(notice_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CountW'(push) - CountW'(read);
      if (read) begin
        head_valid_q <= 1'b1;
      end else if (notice_ready_i) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  assign notice_valid_o = head_valid_q;

  // drop counters, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_drop_q  <= '0;
      notice_drop_q <= '0;
    end else begin
      if (stash_drop_i && (stash_drop_q != '1)) begin
        stash_drop_q <= stash_drop_q + 1'b1;
      end
      if (notice_lost && (notice_drop_q != '1)) begin
        notice_drop_q <= notice_drop_q + 1'b1;
      end
    end
  end

  assign stash_drop_count_o  = stash_drop_q;
  assign notice_drop_count_o = notice_drop_q;

  `DORL_ASSERT_KNOWN(notice_valid_known, notice_valid_i)
  `DORL_ASSERT_KNOWN(stash_drop_known, stash_drop_i)
  `DORL_ASSERT_KNOWN(notice_ready_known, notice_ready_i)
  `DORL_ASSERT(notice_kept, notice_valid_o && !notice_ready_i |=> notice_valid_o)
  `DORL_ASSERT(notice_stable, notice_valid_o && !notice_ready_i |=> $stable(notice_o))
  `DORL_ASSERT(queue_in_range, 32'(count_q) + 32'(head_valid_q) <= NoticeDepth)
  `DORL_ASSERT(depth_power_of_two, (NoticeDepth & (NoticeDepth - 1)) == 0)

endmodule
