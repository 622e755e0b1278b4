`include "dorl_assert.svh"

module dorl_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned Kind = 0,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic we_i,
    input logic [AddrW-1:0] waddr_i,
    input logic [Width-1:0] wdata_i,
    input logic re_i,
    input logic [AddrW-1:0] raddr_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  // a read of the address written in the same cycle returns the old data
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i ^ fault_mask_of(32'(waddr_i));
    end
  end

  assign rdata_o = rdata_q;

`ifdef DORL_RAM_FAULTS
  int unsigned fault_id;

  initial begin
    fault_id = dorl_ram_fault_pkg::dorl_ram_register($sformatf("%m"), Kind, Depth, Width);
  end

  // testbench bit flips, drawn once per written word
  function automatic logic [Width-1:0] fault_mask_of(input int unsigned addr);
    int unsigned flips;
    int unsigned pos[3];
    logic [Width-1:0] mask;
    mask = '0;
    flips = dorl_ram_fault_pkg::dorl_ram_write_hook(fault_id, addr, pos[0], pos[1], pos[2]);
    for (int i = 0; i < 3; i++) begin
      if (i < int'(flips) && pos[i] < Width) begin
        mask[pos[i]] = 1'b1;
      end
    end
    return mask;
  endfunction
`else
  // the kind and address only matter to the testbench fault hook
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned UnusedKind = Kind;

  function automatic logic [Width-1:0] fault_mask_of(input int unsigned addr);
    return '0;
  endfunction
  /* verilator lint_on UNUSEDPARAM */
  /* verilator lint_on UNUSEDSIGNAL */
`endif

  `DORL_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < Depth))
  `DORL_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < Depth))

endmodule
