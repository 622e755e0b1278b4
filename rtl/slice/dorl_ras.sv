`include "dorl_assert.svh"

module dorl_ras
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,
    input cfg_glb_t cfg_i,
    input logic init_done_i,

    input logic data_err_valid_i,
    input err_evt_t data_err_i,
    input line_addr_t data_err_addr_i,
    input logic tag_err_valid_i,
    input err_evt_t tag_err_i,
    input logic ue_valid_i,
    input line_addr_t ue_addr_i,

    input logic rsv_timeout_i,
    input logic [31:0] rsv_timeout_count_i,
    input logic [31:0] stash_drop_count_i,
    input logic [31:0] notice_drop_count_i,
    input logic [31:0] marker_count_i,
    input logic marker_overflow_i,
    output logic marker_overflow_clear_o,

    input logic maint_start_i,
    input maint_cmd_t maint_cmd_i,
    input logic maint_wr_busy_i,
    input logic maint_wr_err_i,
    output logic maint_done_o,
    output logic maint_err_o,

    output logic step_valid_o,
    output sop_step_t step_o,
    input logic step_ready_i,
    input logic step_done_valid_i,
    input sop_step_t step_done_i,

    output logic occ_rd_valid_o,
    output logic [PartW-1:0] occ_rd_part_o,
    input logic [CapW-1:0] occ_rd_data_i,

    input logic sreg_valid_i,
    input sreg_req_t sreg_i,
    output logic [31:0] sreg_rdata_o,
    output slice_irq_t irq_o
);

  localparam int unsigned NumClasses = 4;
  localparam int unsigned NumExt = 3;
  localparam int unsigned ExtStash = 0;
  localparam int unsigned ExtNotice = 1;
  localparam int unsigned ExtRsv = 2;
  localparam int unsigned MarkerCountW = $clog2(MarkerEntries + 1);

  // error log and register fields
  localparam int unsigned LogValidBit = 0;
  localparam int unsigned LogOverflowBit = 1;
  localparam int unsigned LogClassLsb = 2;
  localparam int unsigned LogWordBit = 4;
  localparam int unsigned LogSourceLsb = 5;
  localparam int unsigned LogWayLsb = 8;
  localparam int unsigned LogSetLsb = 16;
  localparam int unsigned UeValidBit = 31;
  localparam int unsigned MarkerOverflowBit = 8;
  localparam int unsigned CeOverflowBit = 16;
  localparam int unsigned CeEntryIdxW = $clog2(CeTableEntries);

  function automatic logic [31:0] sat_add(logic [31:0] value, logic [1:0] amount);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(amount);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  logic data_err_valid_q;
  err_evt_t data_err_q;
  line_addr_t data_err_addr_q;
  logic tag_err_valid_q;
  err_evt_t tag_err_q;
  logic wb_ue_valid_q;
  line_addr_t wb_ue_addr_q;
  logic [MarkerCountW-1:0] marker_count_q;
  logic marker_overflow_q;

  logic wr;
  logic rd;
  logic occ_rd;
  logic data_ce;
  logic data_ue;
  logic tag_ce;
  logic tag_ue;

  logic [31:0] count_q[NumClasses];
  logic [1:0] count_inc[NumClasses];
  logic [1:0] count_inc_q[NumClasses];
  logic [NumClasses-1:0] count_clear;

  logic [31:0] ext_count[NumExt];
  logic [31:0] ext_count_q[NumExt];
  logic [31:0] ext_base_q[NumExt];
  logic [31:0] ext_diff_q[NumExt];
  logic [NumExt-1:0] ext_clear;

  logic log_clear;
  logic log_valid_q;
  logic log_overflow_q;
  err_evt_t log_q;
  logic log_held;

  logic marker_overflow_clear;
  logic marker_overflow_clear_q;

  logic ue_clear;
  logic ue_valid_q;
  line_addr_t ue_addr_q;
  logic ue_held;

  logic [31:0] log_info;
  logic [31:0] rdata_d;
  logic [31:0] rdata_q;
  logic occ_sel_q;
  logic [CapW-1:0] occ_data_q;
  logic [31:0] sreg_rdata_q;
  slice_irq_t irq_q;
  logic unused_inputs;

  // scrub, maintenance and the correctable-error table
  logic retire_valid;
  logic [SetW-1:0] retire_set;
  logic [WayW-1:0] retire_way;
  logic retire_ready;
  logic retired_q;
  logic [SetW-1:0] scrub_pos;
  logic scrub_pass;
  logic ce_free;
  logic [31:0] ce_info;
  logic [CeTableEntries-1:0][31:0] ce_entry;
  logic [31:0] scrub_passes_q;
  logic [31:0] retire_count_q;
  logic scrub_passes_clear;
  logic retire_count_clear;
  logic ce_overflow_clear;
  logic ce_entry_rd;

  // Events and marker state from the other units go straight into flops, so that no port of the
  // block meets logic on both sides. Every event takes the same cycle, which keeps their order.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_err_valid_q <= 1'b0;
      tag_err_valid_q <= 1'b0;
      wb_ue_valid_q <= 1'b0;
      marker_overflow_q <= 1'b0;
    end else begin
      data_err_valid_q <= data_err_valid_i;
      tag_err_valid_q <= tag_err_valid_i;
      wb_ue_valid_q <= ue_valid_i;
      marker_overflow_q <= marker_overflow_i;
    end
  end

  always_ff @(posedge clk_i) begin
    data_err_q <= data_err_i;
    data_err_addr_q <= data_err_addr_i;
    tag_err_q <= tag_err_i;
    wb_ue_addr_q <= ue_addr_i;
    marker_count_q <= marker_count_i[MarkerCountW-1:0];
  end

  assign wr = sreg_valid_i && sreg_i.write;
  assign rd = sreg_valid_i && !sreg_i.write;

  assign data_ce = data_err_valid_q && (data_err_q.cls == ErrDataCe);
  assign data_ue = data_err_valid_q && (data_err_q.cls == ErrDataUe);
  assign tag_ce = tag_err_valid_q && (tag_err_q.cls == ErrTagCe);
  assign tag_ue = tag_err_valid_q && (tag_err_q.cls == ErrTagUe);

  // error counters, an event in the same cycle as a clear is kept
  assign count_inc[ErrDataCe] = 2'(data_ce);
  assign count_inc[ErrDataUe] = 2'(data_ue) + 2'(wb_ue_valid_q);
  assign count_inc[ErrTagCe] = 2'(tag_ce);
  assign count_inc[ErrTagUe] = 2'(tag_ue);

  assign count_clear[ErrDataCe] = wr && (sreg_i.addr == SregDataCeCount);
  assign count_clear[ErrDataUe] = wr && (sreg_i.addr == SregDataUeCount);
  assign count_clear[ErrTagCe] = wr && (sreg_i.addr == SregTagCeCount);
  assign count_clear[ErrTagUe] = wr && (sreg_i.addr == SregTagUeCount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumClasses; c++) begin
        count_q[c] <= '0;
        count_inc_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NumClasses; c++) begin
        count_inc_q[c] <= count_inc[c];
        count_q[c] <= count_clear[c] ? 32'(count_inc_q[c]) : sat_add(count_q[c], count_inc_q[c]);
      end
    end
  end

  // counters kept in other units are cleared by moving a base
  assign ext_count[ExtStash] = stash_drop_count_i;
  assign ext_count[ExtNotice] = notice_drop_count_i;
  assign ext_count[ExtRsv] = rsv_timeout_count_i;

  assign ext_clear[ExtStash] = wr && (sreg_i.addr == SregStashDrop);
  assign ext_clear[ExtNotice] = wr && (sreg_i.addr == SregNoticeDrop);
  assign ext_clear[ExtRsv] = wr && (sreg_i.addr == SregRsvTimeoutCount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < NumExt; e++) begin
        ext_count_q[e] <= '0;
        ext_base_q[e]  <= '0;
        ext_diff_q[e]  <= '0;
      end
    end else begin
      for (int e = 0; e < NumExt; e++) begin
        ext_count_q[e] <= ext_count[e];
        if (ext_clear[e]) begin
          ext_base_q[e] <= ext_count_q[e];
          ext_diff_q[e] <= '0;
        end else begin
          ext_diff_q[e] <= ext_count_q[e] - ext_base_q[e];
        end
      end
    end
  end

  // first error log, data events ahead of tag events in one cycle
  assign log_clear = wr && (sreg_i.addr == SregErrLogInfo) && sreg_i.wdata[LogValidBit];
  assign log_held  = log_valid_q && !log_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_overflow_q <= 1'b0;
      log_q <= '0;
    end else begin
      if (log_clear) begin
        log_valid_q <= 1'b0;
        log_overflow_q <= 1'b0;
        log_q <= '0;
      end

      if (log_held) begin
        if (data_err_valid_q || tag_err_valid_q) begin
          log_overflow_q <= 1'b1;
        end
      end else if (data_err_valid_q) begin
        log_valid_q <= 1'b1;
        log_q <= data_err_q;
        if (tag_err_valid_q) begin
          log_overflow_q <= 1'b1;
        end
      end else if (tag_err_valid_q) begin
        log_valid_q <= 1'b1;
        log_q <= tag_err_q;
      end
    end
  end

  // first uncorrectable line address
  assign ue_clear = wr && (sreg_i.addr == SregUeAddrHi) && sreg_i.wdata[UeValidBit];
  assign ue_held  = ue_valid_q && !ue_clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ue_valid_q <= 1'b0;
      ue_addr_q  <= '0;
    end else begin
      if (ue_clear) begin
        ue_valid_q <= 1'b0;
        ue_addr_q  <= '0;
      end

      if (!ue_held) begin
        if (data_ue) begin
          ue_valid_q <= 1'b1;
          ue_addr_q  <= data_err_addr_q;
        end else if (wb_ue_valid_q) begin
          ue_valid_q <= 1'b1;
          ue_addr_q  <= wb_ue_addr_q;
        end
      end
    end
  end

  // The marker overflow state is kept in dorl_evict, which is another layout block, so its clear
  // leaves from a flop.
  assign marker_overflow_clear = wr && (sreg_i.addr == SregMarkerCount)
      && sreg_i.wdata[MarkerOverflowBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_overflow_clear_q <= 1'b0;
    end else begin
      marker_overflow_clear_q <= marker_overflow_clear;
    end
  end

  assign marker_overflow_clear_o = marker_overflow_clear_q;

  // scrub walker, maintenance sweeper and the step register
  dorl_ras_walk u_walk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i(slice_id_i),
      .scrub_en_i(cfg_i.scrub_en),
      .scrub_interval_i(cfg_i.scrub_interval),
      .init_done_i(init_done_i),
      .maint_start_i(maint_start_i),
      .maint_cmd_i(maint_cmd_i),
      .maint_wr_busy_i(maint_wr_busy_i),
      .maint_wr_err_i(maint_wr_err_i),
      .maint_done_o(maint_done_o),
      .maint_err_o(maint_err_o),
      .retire_valid_i(retire_valid),
      .retire_set_i(retire_set),
      .retire_way_i(retire_way),
      .retire_ready_o(retire_ready),
      .step_valid_o(step_valid_o),
      .step_o(step_o),
      .step_ready_i(step_ready_i),
      .step_done_valid_i(step_done_valid_i),
      .step_done_i(step_done_i),
      .scrub_pos_o(scrub_pos),
      .scrub_pass_o(scrub_pass)
  );

  // a set-and-way clean-invalidate or invalidate frees the entry of its location
  assign ce_free = step_done_valid_i && (step_done_i.kind == StepMaint)
      && (maint_cmd_i.scope == ScopeSetWay) && (maint_cmd_i.op != MaintClean);
  assign ce_overflow_clear = wr && (sreg_i.addr == SregCeTableInfo) && sreg_i.wdata[CeOverflowBit];

  dorl_ras_ce u_ce (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .threshold_i(cfg_i.retire_threshold),
      .ce_valid_i(data_ce),
      .ce_set_i(data_err_q.set),
      .ce_way_i(data_err_q.way),
      .free_valid_i(ce_free),
      .free_set_i(maint_cmd_i.set),
      .free_way_i(maint_cmd_i.way),
      .retire_valid_o(retire_valid),
      .retire_set_o(retire_set),
      .retire_way_o(retire_way),
      .retire_ready_i(retire_ready),
      .overflow_clear_i(ce_overflow_clear),
      .info_o(ce_info),
      .entry_o(ce_entry)
  );

  // Scrub passes and retirements, an event in the same cycle as a clear is kept. A location counts
  // as retired once its step has written the tag entry.
  assign scrub_passes_clear = wr && (sreg_i.addr == SregScrubPasses);
  assign retire_count_clear = wr && (sreg_i.addr == SregRetireCount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_passes_q <= '0;
      retire_count_q <= '0;
      retired_q <= 1'b0;
    end else begin
      retired_q <= step_done_valid_i && (step_done_i.kind == StepRetire);
      scrub_passes_q <= scrub_passes_clear ? 32'(scrub_pass) : sat_add(
          scrub_passes_q, 2'(scrub_pass)
      );
      retire_count_q <= retire_count_clear ? 32'(retired_q) : sat_add(
          retire_count_q, 2'(retired_q)
      );
    end
  end

  // Register reads. The occupancy copy of the tag pipeline is read in every cycle at the partition
  // of the bus address, which comes from a register of dorl_cfg, so neither read pin has logic in
  // this block. Its data is captured without an enable and the read data leaves a register, so
  // dorl_cfg takes it three cycles after the bus request.
  assign occ_rd = rd && (sreg_i.addr >= SregOccBase);
  assign occ_rd_valid_o = 1'b1;
  assign occ_rd_part_o = sreg_i.addr[2+:PartW];
  assign ce_entry_rd = (sreg_i.addr >= SregCeEntryBase)
      && (sreg_i.addr < SregCeEntryBase + SregAddrW'(4 * CeTableEntries));

  always_comb begin
    log_info = '0;
    log_info[LogValidBit] = log_valid_q;
    log_info[LogOverflowBit] = log_overflow_q;
    log_info[LogClassLsb+:2] = log_q.cls;
    log_info[LogWordBit] = log_q.word;
    log_info[LogSourceLsb+:2] = log_q.source;
    log_info[LogWayLsb+:WayW] = log_q.way;
    log_info[LogSetLsb+:SetW] = log_q.set;
  end

  always_comb begin
    rdata_d = '0;
    unique case (sreg_i.addr)
      SregDataCeCount: rdata_d = count_q[ErrDataCe];
      SregDataUeCount: rdata_d = count_q[ErrDataUe];
      SregTagCeCount: rdata_d = count_q[ErrTagCe];
      SregTagUeCount: rdata_d = count_q[ErrTagUe];
      SregErrLogInfo: rdata_d = log_info;
      SregErrLogSyn: rdata_d = 32'(log_q.syn);
      SregUeAddrLo: rdata_d = {ue_addr_q[31-LineOffW:0], LineOffW'(0)};
      SregUeAddrHi: begin
        rdata_d[AddrW-33:0] = ue_addr_q[LineAddrW-1:32-LineOffW];
        rdata_d[UeValidBit] = ue_valid_q;
      end
      SregStashDrop: rdata_d = ext_diff_q[ExtStash];
      SregNoticeDrop: rdata_d = ext_diff_q[ExtNotice];
      SregRsvTimeoutCount: rdata_d = ext_diff_q[ExtRsv];
      SregMarkerCount: begin
        rdata_d[MarkerCountW-1:0]  = marker_count_q;
        rdata_d[MarkerOverflowBit] = marker_overflow_q;
      end
      SregScrubPos: rdata_d = 32'(scrub_pos);
      SregScrubPasses: rdata_d = scrub_passes_q;
      SregRetireCount: rdata_d = retire_count_q;
      SregCeTableInfo: rdata_d = ce_info;
      default: begin
        if (ce_entry_rd) begin
          rdata_d = ce_entry[sreg_i.addr[2+:CeEntryIdxW]];
        end
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    occ_data_q <= occ_rd_data_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      occ_sel_q <= 1'b0;
      sreg_rdata_q <= '0;
    end else begin
      if (rd) begin
        rdata_q   <= rdata_d;
        occ_sel_q <= occ_rd;
      end
      sreg_rdata_q <= occ_sel_q ? 32'(occ_data_q) : rdata_q;
    end
  end

  assign sreg_rdata_o = sreg_rdata_q;

  // interrupt events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= '0;
    end else begin
      irq_q.ce   <= data_ce || tag_ce;
      irq_q.ue   <= data_ue || tag_ue || wb_ue_valid_q;
      irq_q.link <= rsv_timeout_i;
    end
  end

  assign irq_o = irq_q;

  assign unused_inputs = ^{
          marker_count_i[31:MarkerCountW],
          cfg_i.part_count,
          cfg_i.trk_limit,
          cfg_i.rsv_timeout,
          step_done_i.set,
          step_done_i.way
      };

  `DORL_ASSERT(data_err_class, data_err_valid_q |-> data_err_q.cls inside {ErrDataCe, ErrDataUe})
  `DORL_ASSERT(tag_err_class, tag_err_valid_q |-> tag_err_q.cls inside {ErrTagCe, ErrTagUe})
  `DORL_ASSERT(marker_count_range, 32'(marker_count_i) <= MarkerEntries)
  `DORL_ASSERT(log_valid_fields, !log_valid_q |-> log_q == '0 && !log_overflow_q)
  `DORL_ASSERT(occ_one_cycle, rd && occ_rd |=> !$isunknown(occ_rd_data_i))
  `DORL_ASSERT_KNOWN(sreg_valid_known, sreg_valid_i)
  `DORL_ASSERT_KNOWN(data_err_valid_known, data_err_valid_i)
  `DORL_ASSERT_KNOWN(tag_err_valid_known, tag_err_valid_i)
  `DORL_ASSERT_KNOWN(ue_valid_known, ue_valid_i)
  `DORL_ASSERT_KNOWN(irq_known, irq_o)
  `DORL_ASSERT_KNOWN(marker_overflow_clear_known, marker_overflow_clear_o)

endmodule
