`include "dorl_assert.svh"

module dorl_cfg_maint
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [31:0] wdata_i,
    input logic cmd_we_i,
    input logic status_we_i,
    input logic addr_lo_we_i,
    input logic addr_hi_we_i,
    input logic limit_lo_we_i,
    input logic limit_hi_we_i,
    input logic part_we_i,
    input logic setway_we_i,
    output logic cmd_error_o,
    output logic setway_error_o,

    output logic [31:0] cmd_rdata_o,
    output logic [31:0] status_rdata_o,
    output logic [31:0] addr_lo_rdata_o,
    output logic [31:0] addr_hi_rdata_o,
    output logic [31:0] limit_lo_rdata_o,
    output logic [31:0] limit_hi_rdata_o,
    output logic [31:0] part_rdata_o,
    output logic [31:0] setway_rdata_o,

    input logic init_done_i,
    output logic maint_start_o,
    output maint_cmd_t maint_cmd_o,
    input logic [NumSlices-1:0] maint_done_i,
    input logic [NumSlices-1:0] maint_err_i,
    output logic finish_o
);

  // register fields
  localparam int unsigned CmdOpLsb = 0;
  localparam int unsigned CmdScopeLsb = 4;
  localparam int unsigned StatusBusyBit = 0;
  localparam int unsigned StatusDoneBit = 1;
  localparam int unsigned StatusErrorBit = 2;
  localparam int unsigned AddrHiW = LineAddrW - (32 - LineOffW);
  localparam int unsigned SetWayWayLsb = 0;
  localparam int unsigned SetWayWayW = 4;
  localparam int unsigned SetWaySetLsb = 16;
  localparam int unsigned SetWaySetW = 10;
  localparam int unsigned SetWaySliceLsb = 28;
  localparam int unsigned SetWaySliceW = 3;

  logic [31-LineOffW:0] addr_lo_q;
  logic [AddrHiW-1:0] addr_hi_q;
  logic [31-LineOffW:0] limit_lo_q;
  logic [AddrHiW-1:0] limit_hi_q;
  logic [PartW-1:0] maint_part_q;
  logic [SliceW-1:0] maint_slice_q;
  logic [SetW-1:0] maint_set_q;
  logic [WayW-1:0] maint_way_q;
  maint_cmd_t maint_cmd_q;
  logic maint_busy_q;
  logic maint_wait_q;
  logic maint_start_q;
  logic maint_done_q;
  logic maint_error_q;
  logic [NumSlices-1:0] slice_done_q;
  logic [NumSlices-1:0] slice_err_q;
  logic [NumSlices-1:0] slice_armed_q;
  logic maint_finish;
  logic cmd_accept;
  line_addr_t range_first;
  line_addr_t range_last;

  // command checks
  assign range_first = {addr_hi_q, addr_lo_q};
  assign range_last  = {limit_hi_q, limit_lo_q};

  always_comb begin
    cmd_error_o = maint_busy_q;
    if (wdata_i[CmdOpLsb+:2] == MaintNone || wdata_i[CmdScopeLsb+:2] == 2'd3) begin
      cmd_error_o = 1'b1;
    end
    if (wdata_i[CmdScopeLsb+:2] == ScopeRange && range_first > range_last) begin
      cmd_error_o = 1'b1;
    end
  end

  assign setway_error_o = (32'(wdata_i[SetWayWayLsb+:SetWayWayW]) >= NumWays)
      || (32'(wdata_i[SetWaySetLsb+:SetWaySetW]) >= NumSets)
      || (32'(wdata_i[SetWaySliceLsb+:SetWaySliceW]) >= NumSlices);

  // parameters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_lo_q <= '0;
      addr_hi_q <= '0;
      limit_lo_q <= '0;
      limit_hi_q <= '0;
      maint_part_q <= '0;
      maint_slice_q <= '0;
      maint_set_q <= '0;
      maint_way_q <= '0;
    end else begin
      if (addr_lo_we_i) begin
        addr_lo_q <= wdata_i[31:LineOffW];
      end
      if (addr_hi_we_i) begin
        addr_hi_q <= wdata_i[AddrHiW-1:0];
      end
      if (limit_lo_we_i) begin
        limit_lo_q <= wdata_i[31:LineOffW];
      end
      if (limit_hi_we_i) begin
        limit_hi_q <= wdata_i[AddrHiW-1:0];
      end
      if (part_we_i) begin
        maint_part_q <= wdata_i[PartW-1:0];
      end
      if (setway_we_i) begin
        maint_way_q   <= wdata_i[SetWayWayLsb+:WayW];
        maint_set_q   <= wdata_i[SetWaySetLsb+:SetW];
        maint_slice_q <= wdata_i[SetWaySliceLsb+:SliceW];
      end
    end
  end

  // command acceptance, with the parameters copied for the whole operation
  assign cmd_accept = cmd_we_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_cmd_q <= '0;
    end else if (cmd_accept) begin
      maint_cmd_q.op <= maint_op_e'(wdata_i[CmdOpLsb+:2]);
      maint_cmd_q.scope <= maint_scope_e'(wdata_i[CmdScopeLsb+:2]);
      maint_cmd_q.first <= range_first;
      maint_cmd_q.last <= range_last;
      maint_cmd_q.part <= maint_part_q;
      maint_cmd_q.slice <= maint_slice_q;
      maint_cmd_q.set <= maint_set_q;
      maint_cmd_q.way <= maint_way_q;
    end
  end

  // A slice may still show done from the previous operation for a few cycles after the start
  // pulse. Each slice is armed only once its done has been seen low after the pulse, and the
  // operation finishes when every slice is armed and done.
  assign maint_finish = maint_busy_q && !maint_wait_q && !maint_start_q
      && ((slice_armed_q & slice_done_q) == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_busy_q  <= 1'b0;
      maint_wait_q  <= 1'b0;
      maint_start_q <= 1'b0;
      slice_done_q  <= '0;
      slice_err_q   <= '0;
      slice_armed_q <= '0;
    end else begin
      slice_done_q  <= maint_done_i;
      slice_err_q   <= maint_err_i;
      maint_start_q <= maint_wait_q && init_done_i;
      if (cmd_accept) begin
        maint_busy_q <= 1'b1;
        maint_wait_q <= 1'b1;
      end else if (maint_wait_q && init_done_i) begin
        maint_wait_q <= 1'b0;
      end else if (maint_finish) begin
        maint_busy_q <= 1'b0;
      end
      if (maint_start_q) begin
        slice_armed_q <= '0;
      end else begin
        slice_armed_q <= slice_armed_q | ~slice_done_q;
      end
    end
  end

  // done and error, where a finish in the cycle of a clear wins
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_done_q  <= 1'b0;
      maint_error_q <= 1'b0;
    end else begin
      if (maint_finish) begin
        maint_done_q  <= 1'b1;
        maint_error_q <= slice_err_q != '0;
      end else if (status_we_i) begin
        if (wdata_i[StatusDoneBit]) begin
          maint_done_q <= 1'b0;
        end
        if (wdata_i[StatusErrorBit]) begin
          maint_error_q <= 1'b0;
        end
      end
    end
  end

  assign maint_start_o = maint_start_q;
  assign maint_cmd_o = maint_cmd_q;
  assign finish_o = maint_finish;

  // read data
  always_comb begin
    cmd_rdata_o = '0;
    cmd_rdata_o[CmdOpLsb+:2] = maint_cmd_q.op;
    cmd_rdata_o[CmdScopeLsb+:2] = maint_cmd_q.scope;

    status_rdata_o = '0;
    status_rdata_o[StatusBusyBit] = maint_busy_q;
    status_rdata_o[StatusDoneBit] = maint_done_q;
    status_rdata_o[StatusErrorBit] = maint_error_q;

    setway_rdata_o = '0;
    setway_rdata_o[SetWayWayLsb+:SetWayWayW] = SetWayWayW'(maint_way_q);
    setway_rdata_o[SetWaySetLsb+:SetWaySetW] = SetWaySetW'(maint_set_q);
    setway_rdata_o[SetWaySliceLsb+:SetWaySliceW] = SetWaySliceW'(maint_slice_q);
  end

  assign addr_lo_rdata_o = {addr_lo_q, LineOffW'(0)};
  assign addr_hi_rdata_o = 32'(addr_hi_q);
  assign limit_lo_rdata_o = {limit_lo_q, LineOffW'(0)};
  assign limit_hi_rdata_o = 32'(limit_hi_q);
  assign part_rdata_o = 32'(maint_part_q);

  `DORL_ASSERT_KNOWN(cmd_we_known, cmd_we_i)
  `DORL_ASSERT(maint_start_after_init, maint_start_o |-> init_done_i && maint_busy_q)
  `DORL_ASSERT(maint_start_pulse, maint_start_o |=> !maint_start_o)
  `DORL_ASSERT(maint_cmd_held, maint_busy_q && !cmd_accept |=> $stable(maint_cmd_o))
  `DORL_ASSERT(maint_accept_idle, cmd_accept |-> !maint_busy_q)
  `DORL_ASSERT(maint_wait_busy, maint_wait_q |-> maint_busy_q)

endmodule
