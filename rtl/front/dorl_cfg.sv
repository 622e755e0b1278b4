`include "dorl_assert.svh"

module dorl_cfg
  import dorl_pkg::*;
#(
    parameter int unsigned NumLinkCauses = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [ApbAddrW-1:0] apb_paddr_i,
    input logic [31:0] apb_pwdata_i,
    output logic apb_pready_o,
    output logic [31:0] apb_prdata_o,
    output logic apb_pslverr_o,

    output cfg_glb_t cfg_o,
    output logic part_wr_valid_o,
    output part_wr_t part_wr_o,

    output logic [NumSlices-1:0] sreg_valid_o,
    output sreg_req_t sreg_o,
    input logic [NumSlices-1:0][31:0] sreg_rdata_i,

    input slice_irq_t [NumSlices-1:0] slice_irq_i,
    input logic [NumSlices-1:0] slice_init_done_i,

    input logic [NumPorts-1:0][NumLinkCauses-1:0] link_err_i,
    input logic [NumPorts-1:0] refused_i,
    input logic [NumPorts-1:0][SliceW-1:0] refused_slice_i,

    output logic maint_start_o,
    output maint_cmd_t maint_cmd_o,
    input logic [NumSlices-1:0] maint_done_i,
    input logic [NumSlices-1:0] maint_err_i,

    output logic init_done_o,
    output logic irq_ce_o,
    output logic irq_ue_o,
    output logic irq_link_o,
    output logic irq_maint_o
);

  localparam int unsigned SliceIdxW = (NumSlices > 1) ? $clog2(NumSlices) : 1;
  localparam int unsigned SliceSelW = $clog2(RegSliceStride);
  localparam logic [CapW-1:0] CapLimitReset = CapW'(NumSets * NumWays);
  localparam int unsigned RsvTimeoutMin = 128;
  localparam int unsigned CauseW = 3;
  localparam int unsigned CauseSlice = 4;
  localparam int unsigned TimeoutBase = NumPorts * NumLinkCauses;
  localparam int unsigned RefusedBase = TimeoutBase + NumSlices;
  localparam int unsigned NumLinkEvents = RefusedBase + NumPorts;
  localparam int unsigned LinkEventW = $clog2(NumLinkEvents + 1);

  if (NumLinkCauses > CauseSlice) begin : gen_cause_check
    $error("ingress link error causes overlap the slice cause");
  end

  // link error log fields
  localparam int unsigned LogValidBit = 0;
  localparam int unsigned LogOverflowBit = 1;
  localparam int unsigned LogCauseLsb = 4;
  localparam int unsigned LogPortLsb = 8;
  localparam int unsigned LogSliceLsb = 12;
  localparam int unsigned InitSliceLsb = 8;

  // maintenance register fields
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
  localparam logic [SregAddrW-1:0] SregTableEnd = 9'h060;

  typedef enum logic [1:0] {
    ApbIdle,
    ApbSliceIssue,
    ApbSliceData,
    ApbBroadcast
  } apb_state_e;

  typedef enum logic [4:0] {
    SelNone,
    SelId,
    SelPartCount,
    SelTrkLimit,
    SelRsvTimeout,
    SelScrub,
    SelRetire,
    SelIrqStatus,
    SelIrqEnable,
    SelInitStatus,
    SelLinkCount,
    SelLinkLog,
    SelMaintCmd,
    SelMaintStatus,
    SelMaintAddrLo,
    SelMaintAddrHi,
    SelMaintLimitLo,
    SelMaintLimitHi,
    SelMaintPart,
    SelMaintSetWay,
    SelScrubCtrl,
    SelWayMask,
    SelCapLimit,
    SelSlice
  } reg_sel_e;

  typedef struct packed {
    logic valid;
    logic overflow;
    logic [CauseW-1:0] cause;
    logic [PortW-1:0] port;
    logic [2:0] slice;
  } link_log_t;

  apb_state_e state_q;
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;
  logic [SliceIdxW-1:0] slice_q;

  logic [PartW:0] part_count_q;
  logic [TrkW:0] trk_limit_q;
  logic [15:0] rsv_timeout_q;
  logic [31:0] scrub_interval_q;
  logic [7:0] retire_threshold_q;
  logic [IrqRegW-1:0] irq_status_q;
  logic [IrqRegW-1:0] irq_enable_q;
  logic [IrqRegW-1:0] irq_status_d;
  logic [IrqRegW-1:0] irq_enable_d;
  logic [IrqRegW-1:0] irq_q;
  logic [NumSlices-1:0] slice_init_q;
  logic [31:0] link_count_q;
  link_log_t link_log_q;
  link_log_t link_log_d;
  logic [NumParts-1:0][NumWays-1:0] way_mask_q;
  logic [NumParts-1:0][CapW-1:0] cap_limit_q;

  logic part_wr_valid_q;
  part_wr_t part_wr_q;
  logic [NumSlices-1:0] sreg_valid_q;
  sreg_req_t sreg_q;

  logic start;
  reg_sel_e sel;
  logic [PartW-1:0] part_idx;
  logic [SliceIdxW-1:0] slice_idx;
  logic [SregAddrW-1:0] slice_off;
  logic access_error;
  logic wr;
  logic [31:0] local_rdata;
  logic [IrqRegW-1:0] irq_set;
  logic [NumLinkEvents-1:0] link_events;
  logic [LinkEventW-1:0] link_event_count;
  link_log_t first_event;

  logic scrub_en_q;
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
  logic cmd_error;
  logic setway_error;
  logic cmd_accept;
  line_addr_t range_first;
  line_addr_t range_last;

  // a transfer starts in its first access cycle and ends with the pready pulse
  assign start = apb_psel_i && apb_penable_i && (state_q == ApbIdle) && !pready_q;
  assign wr = start && apb_pwrite_i && !access_error;

  // address decode
  assign part_idx = apb_paddr_i[2+:PartW];
  assign slice_off = apb_paddr_i[SregAddrW-1:0];
  assign slice_idx = SliceIdxW'(apb_paddr_i[ApbAddrW-1:SliceSelW] - (RegSliceBase >> SliceSelW));

  always_comb begin
    sel = SelNone;
    if (apb_paddr_i[1:0] == 2'b00) begin
      unique case (apb_paddr_i)
        RegId: sel = SelId;
        RegPartCount: sel = SelPartCount;
        RegTrkLimit: sel = SelTrkLimit;
        RegRsvTimeout: sel = SelRsvTimeout;
        RegScrubInterval: sel = SelScrub;
        RegRetireThreshold: sel = SelRetire;
        RegIrqStatus: sel = SelIrqStatus;
        RegIrqEnable: sel = SelIrqEnable;
        RegInitStatus: sel = SelInitStatus;
        RegLinkErrCount: sel = SelLinkCount;
        RegLinkErrLog: sel = SelLinkLog;
        RegMaintCmd: sel = SelMaintCmd;
        RegMaintStatus: sel = SelMaintStatus;
        RegMaintAddrLo: sel = SelMaintAddrLo;
        RegMaintAddrHi: sel = SelMaintAddrHi;
        RegMaintLimitLo: sel = SelMaintLimitLo;
        RegMaintLimitHi: sel = SelMaintLimitHi;
        RegMaintPart: sel = SelMaintPart;
        RegMaintSetWay: sel = SelMaintSetWay;
        RegScrubCtrl: sel = SelScrubCtrl;
        default: begin
          if (apb_paddr_i >= RegWayMaskBase &&
              apb_paddr_i < RegWayMaskBase + ApbAddrW'(4 * NumParts)) begin
            sel = SelWayMask;
          end else if (apb_paddr_i >= RegCapLimitBase &&
                       apb_paddr_i < RegCapLimitBase + ApbAddrW'(4 * NumParts)) begin
            sel = SelCapLimit;
          end else if (apb_paddr_i >= RegSliceBase &&
                       apb_paddr_i < RegSliceBase + ApbAddrW'(RegSliceStride * NumSlices)) begin
            // the gap between the correctable-error table and the occupancy table is reserved
            if (slice_off < SregTableEnd || slice_off >= SregOccBase) begin
              sel = SelSlice;
            end
          end
        end
      endcase
    end
  end

  // maintenance command checks
  assign range_first = {addr_hi_q, addr_lo_q};
  assign range_last  = {limit_hi_q, limit_lo_q};

  always_comb begin
    cmd_error = maint_busy_q;
    if (apb_pwdata_i[CmdOpLsb+:2] == MaintNone || apb_pwdata_i[CmdScopeLsb+:2] == 2'd3) begin
      cmd_error = 1'b1;
    end
    if (apb_pwdata_i[CmdScopeLsb+:2] == ScopeRange && range_first > range_last) begin
      cmd_error = 1'b1;
    end
  end

  assign setway_error = (32'(apb_pwdata_i[SetWayWayLsb+:SetWayWayW]) >= NumWays)
      || (32'(apb_pwdata_i[SetWaySetLsb+:SetWaySetW]) >= NumSets)
      || (32'(apb_pwdata_i[SetWaySliceLsb+:SetWaySliceW]) >= NumSlices);

  // refusals
  always_comb begin
    access_error = (sel == SelNone);
    if (apb_pwrite_i) begin
      unique case (sel)
        SelPartCount: begin
          access_error = (apb_pwdata_i == '0) || (apb_pwdata_i > NumParts);
        end
        SelTrkLimit: begin
          access_error = (apb_pwdata_i == '0) || (apb_pwdata_i > NumTrk);
        end
        SelRsvTimeout: begin
          access_error = (apb_pwdata_i < RsvTimeoutMin) || (apb_pwdata_i > 32'hFFFF);
        end
        SelMaintCmd: access_error = cmd_error;
        SelMaintSetWay: access_error = setway_error;
        default: ;
      endcase
    end
  end

  // local read data
  always_comb begin
    local_rdata = '0;
    unique case (sel)
      SelId: local_rdata = IdValue;
      SelPartCount: local_rdata = 32'(part_count_q);
      SelTrkLimit: local_rdata = 32'(trk_limit_q);
      SelRsvTimeout: local_rdata = 32'(rsv_timeout_q);
      SelScrub: local_rdata = scrub_interval_q;
      SelRetire: local_rdata = 32'(retire_threshold_q);
      SelIrqStatus: local_rdata = 32'(irq_status_q);
      SelIrqEnable: local_rdata = 32'(irq_enable_q);
      SelInitStatus: begin
        local_rdata[0] = &slice_init_q;
        local_rdata[InitSliceLsb+:NumSlices] = slice_init_q;
      end
      SelLinkCount: local_rdata = link_count_q;
      SelLinkLog: begin
        local_rdata[LogValidBit] = link_log_q.valid;
        local_rdata[LogOverflowBit] = link_log_q.overflow;
        local_rdata[LogCauseLsb+:CauseW] = link_log_q.cause;
        local_rdata[LogPortLsb+:PortW] = link_log_q.port;
        local_rdata[LogSliceLsb+:3] = link_log_q.slice;
      end
      SelMaintCmd: begin
        local_rdata[CmdOpLsb+:2] = maint_cmd_q.op;
        local_rdata[CmdScopeLsb+:2] = maint_cmd_q.scope;
      end
      SelMaintStatus: begin
        local_rdata[StatusBusyBit]  = maint_busy_q;
        local_rdata[StatusDoneBit]  = maint_done_q;
        local_rdata[StatusErrorBit] = maint_error_q;
      end
      SelMaintAddrLo: local_rdata = {addr_lo_q, LineOffW'(0)};
      SelMaintAddrHi: local_rdata = 32'(addr_hi_q);
      SelMaintLimitLo: local_rdata = {limit_lo_q, LineOffW'(0)};
      SelMaintLimitHi: local_rdata = 32'(limit_hi_q);
      SelMaintPart: local_rdata = 32'(maint_part_q);
      SelMaintSetWay: begin
        local_rdata[SetWayWayLsb+:SetWayWayW] = SetWayWayW'(maint_way_q);
        local_rdata[SetWaySetLsb+:SetWaySetW] = SetWaySetW'(maint_set_q);
        local_rdata[SetWaySliceLsb+:SetWaySliceW] = SetWaySliceW'(maint_slice_q);
      end
      SelScrubCtrl: local_rdata = 32'(scrub_en_q);
      SelWayMask: local_rdata = 32'(way_mask_q[part_idx]);
      SelCapLimit: local_rdata = 32'(cap_limit_q[part_idx]);
      default: local_rdata = '0;
    endcase
  end

  // transfer sequencing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ApbIdle;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
      slice_q <= '0;
      sreg_valid_q <= '0;
      part_wr_valid_q <= 1'b0;
    end else begin
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      sreg_valid_q <= '0;
      part_wr_valid_q <= 1'b0;
      unique case (state_q)
        ApbIdle: begin
          if (start) begin
            prdata_q <= (apb_pwrite_i || access_error) ? '0 : local_rdata;
            if (access_error) begin
              pready_q  <= 1'b1;
              pslverr_q <= 1'b1;
            end else if (sel == SelSlice) begin
              slice_q <= slice_idx;
              sreg_valid_q[slice_idx] <= 1'b1;
              state_q <= ApbSliceIssue;
            end else if (apb_pwrite_i && (sel == SelWayMask || sel == SelCapLimit)) begin
              part_wr_valid_q <= 1'b1;
              state_q <= ApbBroadcast;
            end else begin
              pready_q <= 1'b1;
            end
          end
        end
        ApbSliceIssue: state_q <= ApbSliceData;
        ApbSliceData: begin
          prdata_q <= sreg_q.write ? '0 : sreg_rdata_i[slice_q];
          pready_q <= 1'b1;
          state_q  <= ApbIdle;
        end
        ApbBroadcast: begin
          // the slices take the broadcast at the end of this cycle
          pready_q <= 1'b1;
          state_q  <= ApbIdle;
        end
        default: state_q <= ApbIdle;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      sreg_q.write <= apb_pwrite_i;
      sreg_q.addr  <= slice_off;
      sreg_q.wdata <= apb_pwdata_i;
    end
  end

  assign apb_pready_o = pready_q;
  assign apb_pslverr_o = pslverr_q;
  assign apb_prdata_o = prdata_q;
  assign sreg_valid_o = sreg_valid_q;
  assign sreg_o = sreg_q;

  // global configuration
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_count_q <= (PartW + 1)'(NumParts);
      trk_limit_q <= (TrkW + 1)'(TrkLimitDefault);
      rsv_timeout_q <= 16'(RsvTimeoutDefault);
      scrub_interval_q <= '0;
      retire_threshold_q <= '0;
      irq_enable_q <= '0;
    end else if (wr) begin
      unique case (sel)
        SelPartCount: part_count_q <= apb_pwdata_i[PartW:0];
        SelTrkLimit: trk_limit_q <= apb_pwdata_i[TrkW:0];
        SelRsvTimeout: rsv_timeout_q <= apb_pwdata_i[15:0];
        SelScrub: scrub_interval_q <= apb_pwdata_i;
        SelRetire: retire_threshold_q <= apb_pwdata_i[7:0];
        SelIrqEnable: irq_enable_q <= apb_pwdata_i[IrqRegW-1:0];
        default: ;
      endcase
    end
  end

  assign cfg_o.part_count = part_count_q;
  assign cfg_o.trk_limit = trk_limit_q;
  assign cfg_o.rsv_timeout = rsv_timeout_q;
  assign cfg_o.scrub_en = scrub_en_q;
  assign cfg_o.scrub_interval = scrub_interval_q;
  assign cfg_o.retire_threshold = retire_threshold_q;

  // maintenance parameters
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_en_q <= 1'b0;
      addr_lo_q <= '0;
      addr_hi_q <= '0;
      limit_lo_q <= '0;
      limit_hi_q <= '0;
      maint_part_q <= '0;
      maint_slice_q <= '0;
      maint_set_q <= '0;
      maint_way_q <= '0;
    end else if (wr) begin
      unique case (sel)
        SelScrubCtrl: scrub_en_q <= apb_pwdata_i[0];
        SelMaintAddrLo: addr_lo_q <= apb_pwdata_i[31:LineOffW];
        SelMaintAddrHi: addr_hi_q <= apb_pwdata_i[AddrHiW-1:0];
        SelMaintLimitLo: limit_lo_q <= apb_pwdata_i[31:LineOffW];
        SelMaintLimitHi: limit_hi_q <= apb_pwdata_i[AddrHiW-1:0];
        SelMaintPart: maint_part_q <= apb_pwdata_i[PartW-1:0];
        SelMaintSetWay: begin
          maint_way_q   <= apb_pwdata_i[SetWayWayLsb+:WayW];
          maint_set_q   <= apb_pwdata_i[SetWaySetLsb+:SetW];
          maint_slice_q <= apb_pwdata_i[SetWaySliceLsb+:SliceW];
        end
        default: ;
      endcase
    end
  end

  // command acceptance, with the parameters copied for the whole operation
  assign cmd_accept = wr && (sel == SelMaintCmd);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_cmd_q <= '0;
    end else if (cmd_accept) begin
      maint_cmd_q.op <= maint_op_e'(apb_pwdata_i[CmdOpLsb+:2]);
      maint_cmd_q.scope <= maint_scope_e'(apb_pwdata_i[CmdScopeLsb+:2]);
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
      maint_start_q <= maint_wait_q && init_done_o;
      if (cmd_accept) begin
        maint_busy_q <= 1'b1;
        maint_wait_q <= 1'b1;
      end else if (maint_wait_q && init_done_o) begin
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
      end else if (wr && sel == SelMaintStatus) begin
        if (apb_pwdata_i[StatusDoneBit]) begin
          maint_done_q <= 1'b0;
        end
        if (apb_pwdata_i[StatusErrorBit]) begin
          maint_error_q <= 1'b0;
        end
      end
    end
  end

  assign maint_start_o = maint_start_q;
  assign maint_cmd_o   = maint_cmd_q;

  // way masks and capacity limits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumParts; i++) begin
        way_mask_q[i]  <= '1;
        cap_limit_q[i] <= CapLimitReset;
      end
    end else if (wr && sel == SelWayMask) begin
      way_mask_q[part_idx] <= apb_pwdata_i[NumWays-1:0];
    end else if (wr && sel == SelCapLimit) begin
      cap_limit_q[part_idx] <= apb_pwdata_i[CapW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr && sel == SelWayMask) begin
      part_wr_q.idx   <= part_idx;
      part_wr_q.mask  <= apb_pwdata_i[NumWays-1:0];
      part_wr_q.limit <= cap_limit_q[part_idx];
    end else if (wr && sel == SelCapLimit) begin
      part_wr_q.idx   <= part_idx;
      part_wr_q.mask  <= way_mask_q[part_idx];
      part_wr_q.limit <= apb_pwdata_i[CapW-1:0];
    end
  end

  assign part_wr_valid_o = part_wr_valid_q;
  assign part_wr_o = part_wr_q;

  // The link events are registered before they are counted, because the population count and
  // the saturating add do not fit behind an input that arrives late in the cycle.
  logic [NumPorts-1:0][NumLinkCauses-1:0] link_err_q;
  logic [NumPorts-1:0] refused_q;
  logic [NumPorts-1:0][SliceW-1:0] refused_slice_q;
  logic [NumSlices-1:0] slice_link_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_err_q <= '0;
      refused_q <= '0;
      refused_slice_q <= '0;
      slice_link_q <= '0;
    end else begin
      link_err_q <= link_err_i;
      refused_q <= refused_i;
      refused_slice_q <= refused_slice_i;
      for (int s = 0; s < NumSlices; s++) begin
        slice_link_q[s] <= slice_irq_i[s].link;
      end
    end
  end

  // link error events, ingress causes by port first, then slice time-outs and refused resends
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      link_events[p*NumLinkCauses+:NumLinkCauses] = link_err_q[p];
      link_events[RefusedBase+p] = refused_q[p];
    end
    for (int s = 0; s < NumSlices; s++) begin
      link_events[TimeoutBase+s] = slice_link_q[s];
    end

    link_event_count = '0;
    for (int i = 0; i < NumLinkEvents; i++) begin
      link_event_count += LinkEventW'(link_events[i]);
    end

    first_event = '0;
    for (int i = NumLinkEvents - 1; i >= 0; i--) begin
      if (link_events[i]) begin
        first_event = '0;
        first_event.valid = 1'b1;
        if (i < TimeoutBase) begin
          first_event.cause = CauseW'(i % NumLinkCauses);
          first_event.port  = PortW'(i / NumLinkCauses);
        end else if (i < RefusedBase) begin
          first_event.cause = CauseW'(CauseSlice);
          first_event.slice = 3'(i - TimeoutBase);
        end else begin
          first_event.cause = CauseW'(CauseSlice);
          first_event.port  = PortW'(i - RefusedBase);
          first_event.slice = 3'(refused_slice_q[i-RefusedBase]);
        end
      end
    end
  end

  // the log keeps the first error after a clear, and an error arriving with
  // the clear is captured.
  always_comb begin
    link_log_d = link_log_q;
    if (wr && sel == SelLinkLog && apb_pwdata_i[LogValidBit]) begin
      link_log_d = '0;
    end
    if (link_log_d.valid) begin
      link_log_d.overflow |= (link_event_count != '0);
    end else if (first_event.valid) begin
      link_log_d = first_event;
      link_log_d.overflow = (link_event_count > LinkEventW'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_count_q <= '0;
      link_log_q   <= '0;
    end else begin
      link_log_q <= link_log_d;
      if (wr && sel == SelLinkCount) begin
        link_count_q <= 32'(link_event_count);
      end else if (link_count_q > ~32'(link_event_count)) begin
        link_count_q <= '1;
      end else begin
        link_count_q <= link_count_q + 32'(link_event_count);
      end
    end
  end

  // interrupts
  always_comb begin
    irq_set = '0;
    for (int s = 0; s < NumSlices; s++) begin
      irq_set[IrqCe] |= slice_irq_i[s].ce;
      irq_set[IrqUe] |= slice_irq_i[s].ue;
    end
    irq_set[IrqLink] = |link_events;
    irq_set[IrqMaint] = maint_finish;

    irq_status_d = irq_status_q;
    if (wr && sel == SelIrqStatus) begin
      irq_status_d &= ~apb_pwdata_i[IrqRegW-1:0];
    end
    irq_status_d |= irq_set;

    irq_enable_d = irq_enable_q;
    if (wr && sel == SelIrqEnable) begin
      irq_enable_d = apb_pwdata_i[IrqRegW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_q <= '0;
      slice_init_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q <= irq_status_d & irq_enable_d;
      slice_init_q <= slice_init_done_i;
    end
  end

  assign irq_ce_o = irq_q[IrqCe];
  assign irq_ue_o = irq_q[IrqUe];
  assign irq_link_o = irq_q[IrqLink];
  assign irq_maint_o = irq_q[IrqMaint];
  assign init_done_o = &slice_init_q;

  `DORL_ASSERT(pready_in_access, apb_pready_o |-> apb_psel_i && apb_penable_i)
  `DORL_ASSERT(pready_pulse, apb_pready_o |=> !apb_pready_o)
  `DORL_ASSERT(apb_request_held,
               apb_psel_i && apb_penable_i && !apb_pready_o |=> apb_psel_i && $stable
               ({apb_pwrite_i, apb_paddr_i, apb_pwdata_i}))
  `DORL_ASSERT(prdata_zero_on_error, apb_pslverr_o |-> apb_prdata_o == '0)
  `DORL_ASSERT(sreg_one_slice, $onehot0(sreg_valid_o))
  `DORL_ASSERT(broadcast_before_ready, part_wr_valid_o |=> apb_pready_o)
  `DORL_ASSERT(part_count_range, part_count_q >= 1 && part_count_q <= (PartW + 1)'(NumParts))
  `DORL_ASSERT(trk_limit_range, trk_limit_q >= 1 && trk_limit_q <= (TrkW + 1)'(NumTrk))
  `DORL_ASSERT(rsv_timeout_range, rsv_timeout_q >= 16'(RsvTimeoutMin))
  `DORL_ASSERT(init_stays_done, init_done_o |=> init_done_o)
  `DORL_ASSERT(maint_start_after_init, maint_start_o |-> init_done_o && maint_busy_q)
  `DORL_ASSERT(maint_start_pulse, maint_start_o |=> !maint_start_o)
  `DORL_ASSERT(maint_cmd_held, maint_busy_q && !cmd_accept |=> $stable(maint_cmd_o))
  `DORL_ASSERT(maint_accept_idle, cmd_accept |-> !maint_busy_q)
  `DORL_ASSERT(maint_wait_busy, maint_wait_q |-> maint_busy_q)
  `DORL_ASSERT_KNOWN(apb_psel_known, apb_psel_i)
  `DORL_ASSERT_KNOWN(irq_known, irq_q)

endmodule
