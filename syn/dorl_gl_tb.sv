`timescale 1ps / 1ps

module dorl_gl_tb;
  import dorl_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 1200;
  localparam int unsigned AnswerCycles = 200;
  localparam logic [AddrW-1:0] LineAddr = 48'h0000_1234_5640;

  logic clk;
  logic rst_n;

  logic [NumPorts-1:0] ring_req_valid;
  logic [NumPorts*$bits(ring_req_hdr_t)-1:0] ring_req_hdr;
  logic [NumPorts*LineBits-1:0] ring_req_data;
  logic [NumPorts-1:0] ring_req_crd;
  logic [NumPorts-1:0] ring_rsp_valid;
  logic [NumPorts*$bits(ring_rsp_hdr_t)-1:0] ring_rsp_hdr;
  logic [NumPorts*LineBits-1:0] ring_rsp_data;
  logic [NumPorts-1:0] ring_rsp_crd;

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
      .ring_req_valid_i(ring_req_valid),
      .ring_req_hdr_i(ring_req_hdr),
      .ring_req_data_i(ring_req_data),
      .ring_req_crd_o(ring_req_crd),
      .ring_rsp_valid_o(ring_rsp_valid),
      .ring_rsp_hdr_o(ring_rsp_hdr),
      .ring_rsp_data_o(ring_rsp_data),
      .ring_rsp_crd_i(ring_rsp_crd),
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

  logic [NumSlices*5+NumPorts*2+7-1:0] control;
  assign control = {
    ring_req_crd,
    ring_rsp_valid,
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

  always #(1739 / 2) clk = !clk;

  int unsigned errors;
  logic [LineBits-1:0] line;
  int unsigned credits[NumPorts];

  // every flop and macro starts unknown, and reset alone must make the control outputs known
  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    ring_req_valid = '0;
    ring_req_hdr = '0;
    ring_req_data = '0;
    ring_rsp_crd = '0;
    errors = 0;
    for (int p = 0; p < NumPorts; p++) begin
      credits[p] = 0;
    end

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
      end
      for (int p = 0; p < NumPorts; p++) begin
        credits[p] += (ring_req_crd[p] === 1'b1);
      end
      if (cycle % 200 == 0) begin
        $display("cycle %0d after reset", cycle);
      end
    end

    // each port returns one credit per request FIFO entry once initialization ends
    for (int p = 0; p < NumPorts; p++) begin
      if (credits[p] != RingFifoDepth) begin
        errors++;
        $display("port %0d returned %0d credits, expected %0d", p, credits[p], RingFifoDepth);
      end
    end
    $display("gate-level reset check: %0d errors", errors);

    // a full-line write that allocates without memory traffic, then a read hit of that line
    for (int word = 0; word < LineBits / 32; word++) begin
      line[word*32+:32] = 32'h9e37_79b9 * (word + 1);
    end
    for (int credit = 0; credit < RingFifoDepth; credit++) begin
      @(negedge clk);
      ring_rsp_crd = NumPorts'(1);
    end
    @(negedge clk);
    ring_rsp_crd = '0;
    send(RingWriteUnique, 8'h21, line);
    expect_answer(RingRspComp, 8'h21, 'x);
    send(RingRead, 8'h22, '0);
    expect_answer(RingRspData, 8'h22, line);
    $display("gate-level transaction check: %0d errors", errors);
    $finish;
  end

  task automatic send(input ring_op_e opcode, input logic [TxnW-1:0] txn,
                      input logic [LineBits-1:0] data);
    ring_req_hdr_t header;
    header = '0;
    header.opcode = opcode;
    header.txn = txn;
    header.addr = LineAddr;
    header.size = 3'd6;
    header.mask = '1;
    header.allow_retry = 1'b1;
    header.data_parity = ^data;
    header.hdr_parity = ^header;
    @(negedge clk);
    ring_req_valid = NumPorts'(1);
    ring_req_hdr[RingReqHdrW-1:0] = header;
    ring_req_data[LineBits-1:0] = data;
    @(negedge clk);
    ring_req_valid = '0;
  endtask

  task automatic expect_answer(input ring_rsp_kind_e kind, input logic [TxnW-1:0] txn,
                               input logic [LineBits-1:0] data);
    ring_rsp_hdr_t header;
    for (int cycle = 0; cycle < AnswerCycles; cycle++) begin
      @(negedge clk);
      if (ring_rsp_valid[0] !== 1'b1) begin
        continue;
      end
      header = ring_rsp_hdr[RingRspHdrW-1:0];
      if (header.kind !== kind || header.status !== RingStsOk || header.txn !== txn ||
          header.poison !== 1'b0) begin
        errors++;
        $display("txn %h: answer %p, expected kind %s with status ok", txn, header, kind.name());
      end else if (kind == RingRspData && ring_rsp_data[LineBits-1:0] !== data) begin
        errors++;
        $display("txn %h: read data %h, expected %h", txn, ring_rsp_data[LineBits-1:0], data);
      end else begin
        $display("txn %h: %s after %0d cycles", txn, kind.name(), cycle + 1);
      end
      return;
    end
    errors++;
    $display("txn %h: no answer within %0d cycles", txn, AnswerCycles);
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
