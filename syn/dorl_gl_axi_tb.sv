`timescale 1ps / 1ps

module dorl_gl_axi_tb;
  import dorl_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 1200;
  localparam int unsigned AnswerCycles = 200;
  localparam int unsigned QuietCycles = 20;
  localparam logic [AddrW-1:0] LineAddr = 48'h0000_1234_5640;
  localparam logic [SubIdW-1:0] WriteId = 6'h21;
  localparam logic [SubIdW-1:0] ReadId = 6'h22;
  localparam int unsigned Beats = LineBits / AxiDataW;

  logic clk;
  logic rst_n;

  logic [NumPorts-1:0] sub_awvalid;
  logic [NumPorts-1:0] sub_awready;
  logic [NumPorts*SubIdW-1:0] sub_awid;
  logic [NumPorts*AddrW-1:0] sub_awaddr;
  logic [NumPorts*8-1:0] sub_awlen;
  logic [NumPorts*3-1:0] sub_awsize;
  logic [NumPorts*2-1:0] sub_awburst;
  logic [NumPorts-1:0] sub_wvalid;
  logic [NumPorts-1:0] sub_wready;
  logic [NumPorts*AxiDataW-1:0] sub_wdata;
  logic [NumPorts*AxiStrbW-1:0] sub_wstrb;
  logic [NumPorts-1:0] sub_wlast;
  logic [NumPorts-1:0] sub_bvalid;
  logic [NumPorts-1:0] sub_bready;
  logic [NumPorts*SubIdW-1:0] sub_bid;
  logic [NumPorts*2-1:0] sub_bresp;
  logic [NumPorts-1:0] sub_arvalid;
  logic [NumPorts-1:0] sub_arready;
  logic [NumPorts*SubIdW-1:0] sub_arid;
  logic [NumPorts*AddrW-1:0] sub_araddr;
  logic [NumPorts*8-1:0] sub_arlen;
  logic [NumPorts*3-1:0] sub_arsize;
  logic [NumPorts*2-1:0] sub_arburst;
  logic [NumPorts-1:0] sub_rvalid;
  logic [NumPorts-1:0] sub_rready;
  logic [NumPorts*SubIdW-1:0] sub_rid;
  logic [NumPorts*AxiDataW-1:0] sub_rdata;
  logic [NumPorts*2-1:0] sub_rresp;
  logic [NumPorts-1:0] sub_rlast;
  logic [NumPorts-1:0] sub_ruser;

  logic [NumSlices-1:0] mem_awvalid;
  logic [NumSlices-1:0] mem_wvalid;
  logic [NumSlices-1:0] mem_bready;
  logic [NumSlices-1:0] mem_arvalid;
  logic [NumSlices-1:0] mem_rready;
  logic apb_pready;
  logic [31:0] apb_prdata;
  logic apb_pslverr;
  logic notice_valid;
  logic irq_ce;
  logic irq_ue;
  logic irq_link;
  logic irq_maint;

  dorl_top u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .sub_awvalid_i(sub_awvalid),
      .sub_awready_o(sub_awready),
      .sub_awid_i(sub_awid),
      .sub_awaddr_i(sub_awaddr),
      .sub_awlen_i(sub_awlen),
      .sub_awsize_i(sub_awsize),
      .sub_awburst_i(sub_awburst),
      .sub_awuser_i('0),
      .sub_wvalid_i(sub_wvalid),
      .sub_wready_o(sub_wready),
      .sub_wdata_i(sub_wdata),
      .sub_wstrb_i(sub_wstrb),
      .sub_wlast_i(sub_wlast),
      .sub_wuser_i('0),
      .sub_bvalid_o(sub_bvalid),
      .sub_bready_i(sub_bready),
      .sub_bid_o(sub_bid),
      .sub_bresp_o(sub_bresp),
      .sub_arvalid_i(sub_arvalid),
      .sub_arready_o(sub_arready),
      .sub_arid_i(sub_arid),
      .sub_araddr_i(sub_araddr),
      .sub_arlen_i(sub_arlen),
      .sub_arsize_i(sub_arsize),
      .sub_arburst_i(sub_arburst),
      .sub_aruser_i('0),
      .sub_rvalid_o(sub_rvalid),
      .sub_rready_i(sub_rready),
      .sub_rid_o(sub_rid),
      .sub_rdata_o(sub_rdata),
      .sub_rresp_o(sub_rresp),
      .sub_rlast_o(sub_rlast),
      .sub_ruser_o(sub_ruser),
      .mem_awvalid_o(mem_awvalid),
      .mem_awready_i('0),
      .mem_awid_o(),
      .mem_awaddr_o(),
      .mem_awlen_o(),
      .mem_awsize_o(),
      .mem_awburst_o(),
      .mem_awuser_o(),
      .mem_wvalid_o(mem_wvalid),
      .mem_wready_i('0),
      .mem_wdata_o(),
      .mem_wstrb_o(),
      .mem_wlast_o(),
      .mem_wuser_o(),
      .mem_bvalid_i('0),
      .mem_bready_o(mem_bready),
      .mem_bid_i('0),
      .mem_bresp_i('0),
      .mem_arvalid_o(mem_arvalid),
      .mem_arready_i('0),
      .mem_arid_o(),
      .mem_araddr_o(),
      .mem_arlen_o(),
      .mem_arsize_o(),
      .mem_arburst_o(),
      .mem_aruser_o(),
      .mem_rvalid_i('0),
      .mem_rready_o(mem_rready),
      .mem_rid_i('0),
      .mem_rdata_i('0),
      .mem_rresp_i('0),
      .mem_rlast_i('0),
      .mem_ruser_i('0),
      .apb_psel_i(1'b0),
      .apb_penable_i(1'b0),
      .apb_pwrite_i(1'b0),
      .apb_paddr_i('0),
      .apb_pwdata_i('0),
      .apb_pready_o(apb_pready),
      .apb_prdata_o(apb_prdata),
      .apb_pslverr_o(apb_pslverr),
      .notice_valid_o(notice_valid),
      .notice_tgt_o(),
      .notice_addr_o(),
      .notice_part_o(),
      .notice_ready_i(1'b1),
      .irq_ce_o(irq_ce),
      .irq_ue_o(irq_ue),
      .irq_link_o(irq_link),
      .irq_maint_o(irq_maint)
  );

  logic [NumSlices*5+NumPorts*5+7-1:0] control;
  assign control = {
    sub_awready,
    sub_wready,
    sub_bvalid,
    sub_arready,
    sub_rvalid,
    mem_awvalid,
    mem_wvalid,
    mem_bready,
    mem_arvalid,
    mem_rready,
    apb_pready,
    apb_pslverr,
    notice_valid,
    irq_ce,
    irq_ue,
    irq_link,
    irq_maint
  };

  // outputs that must stay low while no request has been sent
  logic [NumSlices*3+NumPorts*2+5-1:0] idle;
  assign idle = {
    sub_bvalid,
    sub_rvalid,
    mem_awvalid,
    mem_wvalid,
    mem_arvalid,
    notice_valid,
    irq_ce,
    irq_ue,
    irq_link,
    irq_maint
  };

  always #(1739 / 2) clk = !clk;

  int unsigned errors;
  logic [LineBits-1:0] line;

  // every flop and macro starts unknown, and reset alone must make the control outputs known
  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    sub_awvalid = '0;
    sub_awid = '0;
    sub_awaddr = '0;
    sub_awlen = '0;
    sub_awsize = '0;
    sub_awburst = '0;
    sub_wvalid = '0;
    sub_wdata = '0;
    sub_wstrb = '0;
    sub_wlast = '0;
    sub_bready = '1;
    sub_arvalid = '0;
    sub_arid = '0;
    sub_araddr = '0;
    sub_arlen = '0;
    sub_arsize = '0;
    sub_arburst = '0;
    sub_rready = '1;
    errors = 0;

    repeat (4) @(posedge clk);
    #100 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #100 rst_n = 1'b1;

    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        errors++;
        if (errors <= 10) begin
          $display("cycle %0d after reset: unknown control output %b", cycle, control);
        end
      end else if (idle !== '0) begin
        errors++;
        if (errors <= 10) begin
          $display("cycle %0d after reset: response or request without a request %b", cycle, idle);
        end
      end
      if (cycle % 200 == 0) begin
        $display("cycle %0d after reset", cycle);
      end
    end
    $display("gate-level reset check: %0d errors", errors);

    // a full-line write that allocates without memory traffic, then a read hit of that line
    for (int word = 0; word < LineBits / 32; word++) begin
      line[word*32+:32] = 32'h9e37_79b9 * (word + 1);
    end

    @(negedge clk);
    sub_awvalid[0] = 1'b1;
    sub_awid[SubIdW-1:0] = WriteId;
    sub_awaddr[AddrW-1:0] = LineAddr;
    sub_awlen[7:0] = 8'(Beats - 1);
    sub_awsize[2:0] = 3'd5;
    sub_awburst[1:0] = 2'b01;
    handshake("write address", 0);
    sub_awvalid = '0;

    for (int beat = 0; beat < Beats; beat++) begin
      sub_wvalid[0] = 1'b1;
      sub_wdata[AxiDataW-1:0] = line[beat*AxiDataW+:AxiDataW];
      sub_wstrb[AxiStrbW-1:0] = '1;
      sub_wlast[0] = (beat == Beats - 1);
      handshake($sformatf("write beat %0d", beat), 1);
    end
    sub_wvalid = '0;
    sub_wlast = '0;
    expect_write_response();

    sub_arvalid[0] = 1'b1;
    sub_arid[SubIdW-1:0] = ReadId;
    sub_araddr[AddrW-1:0] = LineAddr;
    sub_arlen[7:0] = 8'(Beats - 1);
    sub_arsize[2:0] = 3'd5;
    sub_arburst[1:0] = 2'b01;
    handshake("read address", 2);
    sub_arvalid = '0;
    expect_read_data();

    for (int cycle = 0; cycle < QuietCycles; cycle++) begin
      @(negedge clk);
      if (sub_bvalid !== '0 || sub_rvalid !== '0) begin
        errors++;
        $display("response %b %b after the read-back", sub_bvalid, sub_rvalid);
      end
    end
    $display("gate-level transaction check: %0d errors", errors);
    $finish;
  end

  function automatic logic ready_of(input int channel);
    case (channel)
      0: return sub_awready[0];
      1: return sub_wready[0];
      default: return sub_arready[0];
    endcase
  endfunction

  // called at a falling edge with valid driven, returns at the falling edge after the transfer
  task automatic handshake(input string name, input int channel);
    for (int cycle = 0; cycle < AnswerCycles; cycle++) begin
      #100;
      if (ready_of(channel) === 1'b1) begin
        @(negedge clk);
        return;
      end
      @(negedge clk);
    end
    errors++;
    $display("%s: no ready within %0d cycles", name, AnswerCycles);
  endtask

  task automatic expect_write_response();
    for (int cycle = 0; cycle < AnswerCycles; cycle++) begin
      #100;
      if (sub_bvalid[0] === 1'b1) begin
        if (sub_bid[SubIdW-1:0] !== WriteId || sub_bresp[1:0] !== 2'b00) begin
          errors++;
          $display("write: response id %h resp %b, expected id %h okay", sub_bid[SubIdW-1:0],
                   sub_bresp[1:0], WriteId);
        end else begin
          $display("write: okay after %0d cycles", cycle + 1);
        end
        @(negedge clk);
        return;
      end
      @(negedge clk);
    end
    errors++;
    $display("write: no response within %0d cycles", AnswerCycles);
  endtask

  task automatic expect_read_data();
    int unsigned beat;
    beat = 0;
    for (int cycle = 0; cycle < AnswerCycles; cycle++) begin
      #100;
      if (sub_rvalid[0] === 1'b1) begin
        if (sub_rid[SubIdW-1:0] !== ReadId || sub_rresp[1:0] !== 2'b00 || sub_ruser[0] !== 1'b0 ||
            sub_rlast[0] !== (beat == Beats - 1)) begin
          errors++;
          $display("read beat %0d: id %h resp %b user %b last %b, expected id %h okay", beat,
                   sub_rid[SubIdW-1:0], sub_rresp[1:0], sub_ruser[0], sub_rlast[0], ReadId);
        end else if (sub_rdata[AxiDataW-1:0] !== line[beat*AxiDataW+:AxiDataW]) begin
          errors++;
          $display("read beat %0d: data %h, expected %h", beat, sub_rdata[AxiDataW-1:0],
                   line[beat*AxiDataW+:AxiDataW]);
        end
        beat++;
        if (beat == Beats) begin
          $display("read: %0d beats after %0d cycles", Beats, cycle + 1);
          @(negedge clk);
          return;
        end
      end
      @(negedge clk);
    end
    errors++;
    $display("read: %0d of %0d beats within %0d cycles", beat, Beats, AnswerCycles);
  endtask

  // every control output must be low from the fall of reset on, before any clock edge
  initial begin
    @(negedge rst_n);
    #100;
    if (control !== '0) begin
      errors++;
      $display("control output not low at reset %b", control);
    end
    repeat (2) @(negedge clk);
    if (control !== '0) begin
      errors++;
      $display("control output not low during reset %b", control);
    end
  end

endmodule
