module dorl_ram_map_tb;

  parameter int unsigned Dual = 0;
  parameter int unsigned Depth = 64;
  parameter int unsigned Width = 32;
  parameter int unsigned Cycles = 20000;
  localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic clk;
  logic rst_n;
  logic req;
  logic we;
  logic re;
  logic [AddrW-1:0] addr;
  logic [AddrW-1:0] raddr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  if (Dual) begin : gen_1r1w
    dorl_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i(clk),
        .rst_ni(rst_n),
        .we_i(we),
        .waddr_i(addr),
        .wdata_i(wdata),
        .re_i(re),
        .raddr_i(raddr),
        .rdata_o(rdata)
    );
  end else begin : gen_sp
    dorl_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i(clk),
        .rst_ni(rst_n),
        .req_i(req),
        .we_i(we),
        .addr_i(addr),
        .wdata_i(wdata),
        .rdata_o(rdata)
    );
  end

  // the same seed drives the macro and the behavioural build, and their traces are compared
  initial begin
    clk = 1'b0;
    rst_n = 1'b0;
    {req, we, re} = '0;
    addr = '0;
    raddr = '0;
    wdata = '0;
    #5 clk = 1'b1;
    #5 clk = 1'b0;
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      req = ($urandom % 4) != 0;
      we = ($urandom % 3) == 0;
      re = ($urandom % 2) == 0;
      addr = AddrW'($urandom % Depth);
      raddr = (($urandom % 4) == 0) ? addr : AddrW'($urandom % Depth);
      wdata = random_word();
      #5 clk = 1'b1;
      #1 $display("%0d %h", cycle, rdata);
      #4 clk = 1'b0;
    end
    $finish;
  end

endmodule
