// read data is held while the macro is not read
module dorl_fakeram_model #(
    parameter integer BITS = 39,
    parameter integer WORD_DEPTH = 2048,
    parameter integer ADDR_WIDTH = 11
) (
    input clk,
    input ce_in,
    input we_in,
    input [ADDR_WIDTH-1:0] addr_in,
    input [BITS-1:0] wd_in,
    output reg [BITS-1:0] rd_out
);

  reg [BITS-1:0] mem[0:WORD_DEPTH-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

// The platform's fakeregfile models have single-port pins, so this one follows the Liberty view.
// A row read and written at the same edge returns its old contents.
module dorl_fakeregfile_model #(
    parameter integer BITS = 64,
    parameter integer WORD_DEPTH = 64,
    parameter integer ADDR_WIDTH = 6
) (
    input wclk,
    input wen_in,
    input [ADDR_WIDTH-1:0] waddr_in,
    input [BITS-1:0] wdata_in,
    input [BITS-1:0] wmask_in,
    input rclk,
    input ren_in,
    input [ADDR_WIDTH-1:0] raddr_in,
    output reg [BITS-1:0] rdata_out
);

  reg [BITS-1:0] mem[0:WORD_DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

module fakeram7_2048x39 (
    input clk,
    input ce_in,
    input we_in,
    input [10:0] addr_in,
    input [38:0] wd_in,
    output [38:0] rd_out
);
  dorl_fakeram_model #(
      .BITS(39),
      .WORD_DEPTH(2048),
      .ADDR_WIDTH(11)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_256x256 (
    input clk,
    input ce_in,
    input we_in,
    input [7:0] addr_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);
  dorl_fakeram_model #(
      .BITS(256),
      .WORD_DEPTH(256),
      .ADDR_WIDTH(8)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeram7_64x256 (
    input clk,
    input ce_in,
    input we_in,
    input [5:0] addr_in,
    input [255:0] wd_in,
    output [255:0] rd_out
);
  dorl_fakeram_model #(
      .BITS(256),
      .WORD_DEPTH(64),
      .ADDR_WIDTH(6)
  ) u_model (
      .clk(clk),
      .ce_in(ce_in),
      .we_in(we_in),
      .addr_in(addr_in),
      .wd_in(wd_in),
      .rd_out(rd_out)
  );
endmodule

module fakeregfile_128x64 (
    input wclk,
    input wen_in,
    input [6:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in,
    input rclk,
    input ren_in,
    input [6:0] raddr_in,
    output [63:0] rdata_out
);
  dorl_fakeregfile_model #(
      .BITS(64),
      .WORD_DEPTH(128),
      .ADDR_WIDTH(7)
  ) u_model (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_64x64 (
    input wclk,
    input wen_in,
    input [5:0] waddr_in,
    input [63:0] wdata_in,
    input [63:0] wmask_in,
    input rclk,
    input ren_in,
    input [5:0] raddr_in,
    output [63:0] rdata_out
);
  dorl_fakeregfile_model #(
      .BITS(64),
      .WORD_DEPTH(64),
      .ADDR_WIDTH(6)
  ) u_model (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );
endmodule

module fakeregfile_32x46 (
    input wclk,
    input wen_in,
    input [4:0] waddr_in,
    input [45:0] wdata_in,
    input [45:0] wmask_in,
    input rclk,
    input ren_in,
    input [4:0] raddr_in,
    output [45:0] rdata_out
);
  dorl_fakeregfile_model #(
      .BITS(46),
      .WORD_DEPTH(32),
      .ADDR_WIDTH(5)
  ) u_model (
      .wclk(wclk),
      .wen_in(wen_in),
      .waddr_in(waddr_in),
      .wdata_in(wdata_in),
      .wmask_in(wmask_in),
      .rclk(rclk),
      .ren_in(ren_in),
      .raddr_in(raddr_in),
      .rdata_out(rdata_out)
  );
endmodule
