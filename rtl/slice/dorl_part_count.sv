`include "dorl_assert.svh"

module dorl_part_count
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic clear_valid_i,
    input logic [PartW-1:0] clear_part_i,

    input logic step_valid_i,
    input logic [PartW-1:0] step_part_i,

    input logic lookup_valid_i,
    input logic [PartW-1:0] lookup_part_i,
    output logic [CapW-1:0] lookup_count_o,

    input logic read_valid_i,
    input logic [PartW-1:0] read_part_i,
    output logic [CapW-1:0] read_count_o
);

  localparam int unsigned NumCopies = 3;
  localparam int unsigned CopyStep = 0;
  localparam int unsigned CopyLookup = 1;
  localparam int unsigned CopyRead = 2;

  logic step_q;
  logic [PartW-1:0] step_part_q;
  logic forward_q;
  logic [CapW-1:0] forward_count_q;

  logic we;
  logic [PartW-1:0] waddr;
  logic [CapW-1:0] wdata;
  logic [CapW-1:0] base;
  logic [NumCopies-1:0] re;
  logic [NumCopies-1:0][PartW-1:0] raddr;
  logic [NumCopies-1:0][CapW-1:0] rdata;

  // read in the step cycle, write back one more in the next
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= 1'b0;
      step_part_q <= '0;
      forward_q <= 1'b0;
      forward_count_q <= '0;
    end else begin
      step_q <= step_valid_i;
      forward_q <= step_valid_i && we && (waddr == step_part_i);
      if (step_valid_i) begin
        step_part_q <= step_part_i;
        forward_count_q <= wdata;
      end
    end
  end

  // a write in the read cycle is not seen by the read, so it is forwarded
  assign base  = forward_q ? forward_count_q : rdata[CopyStep];

  assign we    = clear_valid_i || step_q;
  assign waddr = clear_valid_i ? clear_part_i : step_part_q;
  assign wdata = clear_valid_i ? '0 : base + 1'b1;

  // one copy per read port, all written alike
  assign re[CopyStep] = step_valid_i;
  assign raddr[CopyStep] = step_part_i;
  assign re[CopyLookup] = lookup_valid_i;
  assign raddr[CopyLookup] = lookup_part_i;
  assign re[CopyRead] = read_valid_i;
  assign raddr[CopyRead] = read_part_i;

  for (genvar c = 0; c < NumCopies; c++) begin : gen_copy
    dorl_ram_1r1w #(
        .Depth(NumParts),
        .Width(CapW),
        .Kind (9)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (we),
        .waddr_i(waddr),
        .wdata_i(wdata),
        .re_i   (re[c]),
        .raddr_i(raddr[c]),
        .rdata_o(rdata[c])
    );
  end

  assign lookup_count_o = rdata[CopyLookup];
  assign read_count_o   = rdata[CopyRead];

  `DORL_ASSERT(no_step_in_clear, clear_valid_i |-> !step_valid_i && !step_q)
  `DORL_ASSERT_KNOWN(step_known, step_valid_i)
  `DORL_ASSERT_KNOWN(clear_known, clear_valid_i)

endmodule
