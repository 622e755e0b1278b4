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

  localparam int unsigned CountW = $clog2(NoticeDepth + 2);
  localparam int unsigned QueueLimit = NoticeDepth - 2;

  logic in_valid_q;
  notice_t in_q;
  logic stash_drop_q;
  logic ready_q;

  logic [CountW-1:0] count;
  logic unused_push_ready;
  logic push;
  logic head_valid;
  notice_t head;
  logic send;
  logic out_valid_q;
  notice_t out_q;
  logic queue_full;
  logic notice_lost;
  logic [31:0] stash_drop_count_q;
  logic [31:0] notice_drop_count_q;

  // Every input is captured without an enable before it meets logic or the queue macro, which
  // keeps the short paths from the ports away from the macro pins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      stash_drop_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      in_valid_q <= notice_valid_i;
      stash_drop_q <= stash_drop_i;
      ready_q <= notice_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    in_q <= notice_i;
  end

  // A notice that meets a full queue is lost even if the head leaves in the same cycle. The queue
  // stops at QueueLimit because dorl_notice_arb can hold four notices of one slice.
  assign queue_full = 32'(count) == QueueLimit;
  assign push = in_valid_q && !queue_full;
  assign notice_lost = in_valid_q && queue_full;

  dorl_ram_queue #(
      .Depth(NoticeDepth),
      .T(notice_t)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(push),
      .push_ready_o(unused_push_ready),
      .push_data_i(in_q),
      .pop_valid_o(head_valid),
      .pop_ready_i(send),
      .pop_data_o(head),
      .count_o(count)
  );

  // The ready of dorl_notice_arb promises room for a notice sent two cycles later, so a notice
  // leaves as a one-cycle valid whenever the registered ready is high.
  assign send = head_valid && ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send) begin
      out_q <= head;
    end
  end

  assign notice_valid_o = out_valid_q;
  assign notice_o = out_q;

  // drop counters, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stash_drop_count_q  <= '0;
      notice_drop_count_q <= '0;
    end else begin
      if (stash_drop_q && (stash_drop_count_q != '1)) begin
        stash_drop_count_q <= stash_drop_count_q + 1'b1;
      end
      if (notice_lost && (notice_drop_count_q != '1)) begin
        notice_drop_count_q <= notice_drop_count_q + 1'b1;
      end
    end
  end

  assign stash_drop_count_o  = stash_drop_count_q;
  assign notice_drop_count_o = notice_drop_count_q;

  `DORL_ASSERT_KNOWN(notice_valid_known, notice_valid_i)
  `DORL_ASSERT_KNOWN(stash_drop_known, stash_drop_i)
  `DORL_ASSERT_KNOWN(notice_ready_known, notice_ready_i)
  `DORL_ASSERT(queue_in_range, 32'(count) <= QueueLimit)
  `DORL_ASSERT(send_pulse_known, !$isunknown(out_valid_q))

endmodule
