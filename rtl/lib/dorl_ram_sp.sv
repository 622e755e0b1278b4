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

`ifdef DORL_MACROS
  // ASAP7 fakeram tiles, rows by address and columns by bit
  localparam int unsigned MacroDepth = (Depth > 1024) ? 2048 : (Depth > 64) ? 256 : 64;
  localparam int unsigned MacroWidth = (MacroDepth == 2048) ? 39 : 256;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadW = Cols * MacroWidth;

  logic [MacroAddrW-1:0] macro_addr;
  logic [RowW-1:0] row;
  logic [PadW-1:0] macro_wdata;
  logic [Rows*PadW-1:0] row_rdata;
  logic rd_q;
  logic [RowW-1:0] row_q;
  logic [Width-1:0] rdata_q;

  assign macro_addr = MacroAddrW'(addr_i);
  assign row = (Rows > 1) ? RowW'(addr_i >> MacroAddrW) : '0;
  assign macro_wdata = PadW'(wdata_i);

  for (genvar r = 0; r < Rows; r++) begin : gen_row
    logic ce;

    assign ce = req_i && (row == RowW'(r));

    for (genvar c = 0; c < Cols; c++) begin : gen_col
      if (MacroDepth == 2048) begin : gen_2048x39
        fakeram7_2048x39 u_macro (
            .clk(clk_i),
            .ce_in(ce),
            .we_in(we_i),
            .addr_in(macro_addr),
            .wd_in(macro_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out(row_rdata[r*PadW+c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 256) begin : gen_256x256
        fakeram7_256x256 u_macro (
            .clk(clk_i),
            .ce_in(ce),
            .we_in(we_i),
            .addr_in(macro_addr),
            .wd_in(macro_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out(row_rdata[r*PadW+c*MacroWidth+:MacroWidth])
        );
      end else begin : gen_64x256
        fakeram7_64x256 u_macro (
            .clk(clk_i),
            .ce_in(ce),
            .we_in(we_i),
            .addr_in(macro_addr),
            .wd_in(macro_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out(row_rdata[r*PadW+c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  // the macro reads in the request cycle, the output register keeps the two-cycle timing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_q  <= 1'b0;
      row_q <= '0;
    end else begin
      rd_q <= req_i && !we_i;
      if (req_i) begin
        row_q <= row;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_q) begin
      rdata_q <= row_rdata[32'(row_q)*PadW+:Width];
    end
  end

  assign rdata_o = rdata_q;

  // the kind only matters to the testbench fault hook
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned UnusedKind = Kind;
  /* verilator lint_on UNUSEDPARAM */
`else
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

`endif

  `DORL_ASSERT(addr_in_range, req_i |-> (32'(addr_i) < Depth))

endmodule
