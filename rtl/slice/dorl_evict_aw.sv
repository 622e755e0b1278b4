`include "dorl_assert.svh"

module dorl_evict_aw
  import dorl_pkg::*;
#(
    parameter int unsigned IssueDepth = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic alloc_i,
    input logic [VbW-1:0] alloc_idx_i,
    input line_addr_t alloc_addr_i,
    input logic [PartW-1:0] alloc_part_i,

    input logic [VbEntries-1:0] ready_i,
    output logic issue_fire_o,
    output logic [VbEntries-1:0] issue_gnt_o,
    output logic [VbW-1:0] issue_idx_o,

    output logic line_valid_o,
    output logic [VbW-1:0] line_idx_o,
    input logic line_read_i,

    output logic mem_awvalid_o,
    input logic mem_awready_i,
    output logic [MemIdW-1:0] mem_awid_o,
    output logic [AddrW-1:0] mem_awaddr_o,
    output logic [7:0] mem_awlen_o,
    output logic [2:0] mem_awsize_o,
    output logic [1:0] mem_awburst_o,
    output logic [MemUserW-1:0] mem_awuser_o
);

  localparam int unsigned IssueCountW = $clog2(IssueDepth + 1);

  typedef logic [VbW-1:0] vb_idx_t;

  typedef struct packed {
    line_addr_t addr;
    logic [PartW-1:0] part;
  } aw_meta_t;

  logic [VbEntries-1:0] issue_gnt;
  vb_idx_t issue_idx;
  logic issue_any;
  logic issue_ready;
  logic issue_fire;
  logic meta_free;
  logic meta_valid_q;
  vb_idx_t meta_idx_q;
  aw_meta_t aw_wdata;
  aw_meta_t aw_meta;
  logic aw_load;
  logic aw_valid_q;
  logic aw_empty_q;
  vb_idx_t aw_idx_q;
  aw_meta_t aw_q;
  logic [IssueCountW-1:0] unused_issue_count;

  // entry address and partition, read when the entry is issued
  assign aw_wdata = '{addr: alloc_addr_i, part: alloc_part_i};

  dorl_ram_1r1w #(
      .Depth(VbEntries),
      .Width($bits(aw_meta_t))
  ) u_aw_meta (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(alloc_i),
      .waddr_i(alloc_idx_i),
      .wdata_i(aw_wdata),
      .re_i(issue_fire),
      .raddr_i(issue_idx),
      .rdata_o(aw_meta)
  );

  // pick an entry to send
  assign aw_load = meta_valid_q && (aw_empty_q || mem_awready_i);
  assign meta_free = !meta_valid_q || aw_load;
  assign issue_fire = issue_any && meta_free && issue_ready;

  dorl_rr_arb #(
      .N(VbEntries)
  ) u_issue_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(ready_i),
      .advance_i(issue_fire),
      .gnt_o(issue_gnt),
      .idx_o(issue_idx),
      .valid_o(issue_any)
  );

  // The meta RAM output holds while no entry is issued, and it is copied into the AW register,
  // because a macro's clock to output leaves too little of the port budget. The AW valid flop
  // drives only the port, and an inverted copy (which synthesis does not merge) the enables.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_valid_q <= 1'b0;
      aw_valid_q   <= 1'b0;
      aw_empty_q   <= 1'b1;
    end else begin
      if (meta_free) begin
        meta_valid_q <= issue_fire;
      end
      if (aw_empty_q || mem_awready_i) begin
        aw_valid_q <= meta_valid_q;
        aw_empty_q <= !meta_valid_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_fire) begin
      meta_idx_q <= issue_idx;
    end
    if (aw_load) begin
      aw_idx_q <= meta_idx_q;
      aw_q <= aw_meta;
    end
  end

  assign mem_awvalid_o = aw_valid_q;
  assign mem_awid_o = MemIdW'(aw_idx_q);
  assign mem_awaddr_o = {aw_q.addr, {LineOffW{1'b0}}};
  assign mem_awlen_o = 8'd1;
  assign mem_awsize_o = 3'd5;
  assign mem_awburst_o = BurstIncr;
  assign mem_awuser_o = MemUserW'(aw_q.part);

  // W beats follow the AW order
  dorl_fifo #(
      .Depth(IssueDepth),
      .T(vb_idx_t)
  ) u_issue_fifo (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_valid_i(issue_fire),
      .push_ready_o(issue_ready),
      .push_data_i(issue_idx),
      .pop_valid_o(line_valid_o),
      .pop_ready_i(line_read_i),
      .pop_data_o(line_idx_o),
      .count_o(unused_issue_count)
  );

  assign issue_fire_o = issue_fire;
  assign issue_gnt_o  = issue_gnt;
  assign issue_idx_o  = issue_idx;

  `DORL_ASSERT_KNOWN(awready_known, mem_awready_i)
  `DORL_ASSERT(aw_kept, mem_awvalid_o && !mem_awready_i |=> mem_awvalid_o)
  `DORL_ASSERT(aw_empty_flag, aw_empty_q == !aw_valid_q)
  `DORL_ASSERT(aw_stable, mem_awvalid_o && !mem_awready_i |=> $stable({mem_awid_o, mem_awaddr_o,
                                                                       mem_awuser_o}))
  `DORL_ASSERT(issue_has_entry, issue_fire |-> ready_i[issue_idx])

endmodule
