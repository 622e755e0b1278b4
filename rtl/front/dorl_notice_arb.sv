`include "dorl_assert.svh"

module dorl_notice_arb
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NumSlices-1:0] slice_notice_valid_i,
    input notice_t [NumSlices-1:0] slice_notice_i,
    output logic [NumSlices-1:0] slice_notice_ready_o,

    output logic notice_valid_o,
    output notice_t notice_o,
    input logic notice_ready_i
);

  localparam int unsigned SliceIdxW = (NumSlices > 1) ? $clog2(NumSlices) : 1;
  localparam int unsigned SkidDepth = 2;

  logic [NumSlices-1:0] grant;
  logic [SliceIdxW-1:0] winner;
  logic any_valid;
  logic push_ready;
  logic [$clog2(SkidDepth+1)-1:0] skid_count;
  logic unused_checks;

  dorl_rr_arb #(
      .N(NumSlices)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(slice_notice_valid_i),
      .advance_i(push_ready),
      .gnt_o(grant),
      .idx_o(winner),
      .valid_o(any_valid)
  );

  assign slice_notice_ready_o = push_ready ? grant : '0;

  // two entries keep the port ready off the slices' paths
  dorl_fifo #(
      .Depth(SkidDepth),
      .T(notice_t)
  ) u_skid (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(any_valid),
      .push_ready_o(push_ready),
      .push_data_i(slice_notice_i[winner]),
      .pop_valid_o(notice_valid_o),
      .pop_ready_i(notice_ready_i),
      .pop_data_o(notice_o),
      .count_o(skid_count)
  );

  assign unused_checks = ^skid_count;

  `DORL_ASSERT(skid_in_range, 32'(skid_count) <= SkidDepth)
  `DORL_ASSERT_KNOWN(notice_ready_known, notice_ready_i)
  `DORL_ASSERT(slice_ready_granted, (slice_notice_ready_o & ~slice_notice_valid_i) == '0)
  `DORL_ASSERT(notice_held, notice_valid_o && !notice_ready_i |=> notice_valid_o && $stable
                            (notice_o))

endmodule
