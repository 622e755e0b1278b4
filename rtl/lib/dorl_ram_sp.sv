`include "dorl_assert.svh"

module dorl_ram_sp #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 32,
    parameter int unsigned Kind = 0,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic req_i,
    input logic we_i,
    input logic [AddrW-1:0] addr_i,
    input logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  logic [Width-1:0] mem_q[Depth];
  logic rd_q;
  logic [AddrW-1:0] addr_q;
  logic [Width-1:0] rdata_q;

  // address registered in the first cycle, data in the second
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q <= 1'b0;
    end else begin
      rd_q <= req_i && !we_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      addr_q <= addr_i;
    end
    if (rd_q) begin
      rdata_q <= mem_q[addr_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) begin
      mem_q[addr_i] <= wdata_i ^ fault_mask_of(32'(addr_i));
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

  `DORL_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < Depth))

endmodule
