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

`ifdef DORL_MACROS
  // ASAP7 fakeregfile tiles, a narrow deep array packs Fold entries per macro word
  localparam int unsigned MacroDepth = (Depth > 64) ? 128 : (Depth > 32) ? 64 : 32;
  localparam int unsigned MacroWidth = (MacroDepth == 32) ? 46 : 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Fold = (MacroDepth < 128) ? 1 : (Width <= 16) ? 4 : (Width <= 32) ? 2 : 1;
  localparam int unsigned FoldW = (Fold > 1) ? $clog2(Fold) : 1;
  localparam int unsigned Words = (Depth + Fold - 1) / Fold;
  localparam int unsigned Rows = (Words + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Fold * Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PadW = Cols * MacroWidth;

  typedef struct packed {
    logic [RowW-1:0] row;
    logic [MacroAddrW-1:0] word;
    logic [FoldW-1:0] lane;
  } macro_addr_t;

  function automatic macro_addr_t split_addr(input logic [AddrW-1:0] addr);
    macro_addr_t split;
    logic [AddrW-1:0] word;
    word = (Fold > 1) ? (addr >> $clog2(Fold)) : addr;
    split.lane = (Fold > 1) ? FoldW'(addr) : '0;
    split.word = MacroAddrW'(word);
    split.row = (Rows > 1) ? RowW'(word >> MacroAddrW) : '0;
    return split;
  endfunction

  macro_addr_t waddr;
  macro_addr_t raddr;
  logic [PadW-1:0] macro_wdata;
  logic [PadW-1:0] macro_wmask;
  logic [Rows*PadW-1:0] row_rdata;
  logic [RowW-1:0] row_q;
  logic [FoldW-1:0] lane_q;

  assign waddr = split_addr(waddr_i);
  assign raddr = split_addr(raddr_i);

  // every lane carries the write data, the mask picks one
  always_comb begin
    macro_wdata = '0;
    macro_wmask = '0;
    for (int f = 0; f < Fold; f++) begin
      macro_wdata[f*Width+:Width] = wdata_i;
      if (FoldW'(f) == waddr.lane) begin
        macro_wmask[f*Width+:Width] = '1;
      end
    end
  end

  for (genvar r = 0; r < Rows; r++) begin : gen_row
    logic wen;
    logic ren;

    assign wen = we_i && (waddr.row == RowW'(r));
    assign ren = re_i && (raddr.row == RowW'(r));

    for (genvar c = 0; c < Cols; c++) begin : gen_col
      if (MacroDepth == 128) begin : gen_128x64
        fakeregfile_128x64 u_macro (
            .wclk(clk_i),
            .wen_in(wen),
            .waddr_in(waddr.word),
            .wdata_in(macro_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in(macro_wmask[c*MacroWidth+:MacroWidth]),
            .rclk(clk_i),
            .ren_in(ren),
            .raddr_in(raddr.word),
            .rdata_out(row_rdata[r*PadW+c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 64) begin : gen_64x64
        fakeregfile_64x64 u_macro (
            .wclk(clk_i),
            .wen_in(wen),
            .waddr_in(waddr.word),
            .wdata_in(macro_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in(macro_wmask[c*MacroWidth+:MacroWidth]),
            .rclk(clk_i),
            .ren_in(ren),
            .raddr_in(raddr.word),
            .rdata_out(row_rdata[r*PadW+c*MacroWidth+:MacroWidth])
        );
      end else begin : gen_32x46
        fakeregfile_32x46 u_macro (
            .wclk(clk_i),
            .wen_in(wen),
            .waddr_in(waddr.word),
            .wdata_in(macro_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in(macro_wmask[c*MacroWidth+:MacroWidth]),
            .rclk(clk_i),
            .ren_in(ren),
            .raddr_in(raddr.word),
            .rdata_out(row_rdata[r*PadW+c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  // the register file keeps its read data while ren_in is low, and the selects follow it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q  <= '0;
      lane_q <= '0;
    end else if (re_i) begin
      row_q  <= raddr.row;
      lane_q <= raddr.lane;
    end
  end

  assign rdata_o = row_rdata[32'(row_q)*PadW+32'(lane_q)*Width+:Width];

  // the kind only matters to the testbench fault hook
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned UnusedKind = Kind;
  /* verilator lint_on UNUSEDPARAM */
`else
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

`endif

  `DORL_ASSERT(waddr_in_range, we_i |-> (32'(waddr_i) < Depth))
  `DORL_ASSERT(raddr_in_range, re_i |-> (32'(raddr_i) < Depth))

endmodule
