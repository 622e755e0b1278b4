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
  localparam int unsigned InitSliceLsb = 8;
  localparam logic [SregAddrW-1:0] SregTableEnd = 9'h060;

  typedef enum logic [2:0] {
    ApbIdle,
    ApbSliceIssue,
    ApbSliceRead,
    ApbSliceHold,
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
  logic init_done_q;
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
  logic scrub_en_q;

  // maintenance and link error registers
  logic cmd_error;
  logic setway_error;
  logic maint_finish;
  logic [31:0] maint_cmd_rdata;
  logic [31:0] maint_status_rdata;
  logic [31:0] maint_addr_lo_rdata;
  logic [31:0] maint_addr_hi_rdata;
  logic [31:0] maint_limit_lo_rdata;
  logic [31:0] maint_limit_hi_rdata;
  logic [31:0] maint_part_rdata;
  logic [31:0] maint_setway_rdata;
  logic [NumSlices-1:0] slice_link;
  logic link_event;
  logic [31:0] link_count_rdata;
  logic [31:0] link_log_rdata;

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
        local_rdata[0] = init_done_q;
        local_rdata[InitSliceLsb+:NumSlices] = slice_init_q;
      end
      SelLinkCount: local_rdata = link_count_rdata;
      SelLinkLog: local_rdata = link_log_rdata;
      SelMaintCmd: local_rdata = maint_cmd_rdata;
      SelMaintStatus: local_rdata = maint_status_rdata;
      SelMaintAddrLo: local_rdata = maint_addr_lo_rdata;
      SelMaintAddrHi: local_rdata = maint_addr_hi_rdata;
      SelMaintLimitLo: local_rdata = maint_limit_lo_rdata;
      SelMaintLimitHi: local_rdata = maint_limit_hi_rdata;
      SelMaintPart: local_rdata = maint_part_rdata;
      SelMaintSetWay: local_rdata = maint_setway_rdata;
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
        // the slice read data leaves a register of dorl_ras three cycles after the request
        ApbSliceIssue: state_q <= ApbSliceRead;
        ApbSliceRead: state_q <= ApbSliceHold;
        ApbSliceHold: state_q <= ApbSliceData;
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

  // scrub enable
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_en_q <= 1'b0;
    end else if (wr && sel == SelScrubCtrl) begin
      scrub_en_q <= apb_pwdata_i[0];
    end
  end

  // maintenance
  dorl_cfg_maint u_maint (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wdata_i(apb_pwdata_i),
      .cmd_we_i(wr && sel == SelMaintCmd),
      .status_we_i(wr && sel == SelMaintStatus),
      .addr_lo_we_i(wr && sel == SelMaintAddrLo),
      .addr_hi_we_i(wr && sel == SelMaintAddrHi),
      .limit_lo_we_i(wr && sel == SelMaintLimitLo),
      .limit_hi_we_i(wr && sel == SelMaintLimitHi),
      .part_we_i(wr && sel == SelMaintPart),
      .setway_we_i(wr && sel == SelMaintSetWay),
      .cmd_error_o(cmd_error),
      .setway_error_o(setway_error),
      .cmd_rdata_o(maint_cmd_rdata),
      .status_rdata_o(maint_status_rdata),
      .addr_lo_rdata_o(maint_addr_lo_rdata),
      .addr_hi_rdata_o(maint_addr_hi_rdata),
      .limit_lo_rdata_o(maint_limit_lo_rdata),
      .limit_hi_rdata_o(maint_limit_hi_rdata),
      .part_rdata_o(maint_part_rdata),
      .setway_rdata_o(maint_setway_rdata),
      .init_done_i(init_done_q),
      .maint_start_o(maint_start_o),
      .maint_cmd_o(maint_cmd_o),
      .maint_done_i(maint_done_i),
      .maint_err_i(maint_err_i),
      .finish_o(maint_finish)
  );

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

  // link errors
  for (genvar s = 0; s < NumSlices; s++) begin : gen_slice_link
    assign slice_link[s] = slice_irq_i[s].link;
  end

  dorl_cfg_link #(
      .NumLinkCauses(NumLinkCauses)
  ) u_link (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .link_err_i(link_err_i),
      .refused_i(refused_i),
      .refused_slice_i(refused_slice_i),
      .slice_link_i(slice_link),
      .wdata_i(apb_pwdata_i),
      .count_we_i(wr && sel == SelLinkCount),
      .log_we_i(wr && sel == SelLinkLog),
      .count_rdata_o(link_count_rdata),
      .log_rdata_o(link_log_rdata),
      .event_o(link_event)
  );

  // interrupts
  always_comb begin
    irq_set = '0;
    for (int s = 0; s < NumSlices; s++) begin
      irq_set[IrqCe] |= slice_irq_i[s].ce;
      irq_set[IrqUe] |= slice_irq_i[s].ue;
    end
    irq_set[IrqLink] = link_event;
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
      init_done_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_q <= irq_status_d & irq_enable_d;
      slice_init_q <= slice_init_done_i;
      init_done_q <= &slice_init_q;
    end
  end

  assign irq_ce_o = irq_q[IrqCe];
  assign irq_ue_o = irq_q[IrqUe];
  assign irq_link_o = irq_q[IrqLink];
  assign irq_maint_o = irq_q[IrqMaint];
  // the ingress blocks act on the done flag directly, so it leaves from a register
  assign init_done_o = init_done_q;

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
  `DORL_ASSERT_KNOWN(apb_psel_known, apb_psel_i)
  `DORL_ASSERT_KNOWN(irq_known, irq_q)

endmodule
