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

  logic [CountW-1:0] count;
  logic unused_push_ready;
  logic push;
  logic head_valid;
  notice_t head;
  logic out_load;
  logic out_valid_q;
  notice_t out_q;
  logic queue_full;
  logic notice_lost;
  logic [31:0] stash_drop_q;
  logic [31:0] notice_drop_q;

  // A notice that meets a full queue is lost even if the head leaves in the same cycle. The queue
  // and the output register together stop one notice short of the depth, because dorl_notice_arb
  // can hold three notices of one slice (two in its skid buffer and one in its output register).
  assign queue_full = (32'(count) + 32'(out_valid_q) == NoticeDepth - 1);
  assign push = notice_valid_i && !queue_full;
  assign notice_lost = notice_valid_i && queue_full;

  dorl_ram_queue #(
      .Depth(NoticeDepth),
      .T(notice_t)
  ) u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(push),
      .push_ready_o(unused_push_ready),
      .push_data_i(notice_i),
      .pop_valid_o(head_valid),
      .pop_ready_i(out_load),
      .pop_data_o(head),
      .count_o(count)
  );

  // output register, so that the notice does not leave from the RAM output
  assign out_load = !out_valid_q || notice_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q <= head_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_load && head_valid) begin
      out_q <= head;
    end
  end

  assign notice_valid_o = out_valid_q;
  assign notice_o = out_q;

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
  `DORL_ASSERT(queue_in_range, 32'(count) + 32'(out_valid_q) < NoticeDepth)

endmodule
