`include "dorl_assert.svh"

module dorl_slice
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,

    input logic req_valid_i,
    input line_req_t req_i,
    output logic [NumPorts-1:0] acc_trk_o,
    output logic [NumPorts-1:0] acc_rsp_o,

    output logic [NumPorts-1:0] rsp_valid_o,
    output line_rsp_t [NumPorts-1:0] rsp_o,
    input logic [NumPorts-1:0] rsp_ready_i,

    output logic mem_awvalid_o,
    input logic mem_awready_i,
    output logic [MemIdW-1:0] mem_awid_o,
    output logic [AddrW-1:0] mem_awaddr_o,
    output logic [7:0] mem_awlen_o,
    output logic [2:0] mem_awsize_o,
    output logic [1:0] mem_awburst_o,
    output logic [MemUserW-1:0] mem_awuser_o,
    output logic mem_wvalid_o,
    input logic mem_wready_i,
    output logic [AxiDataW-1:0] mem_wdata_o,
    output logic [AxiStrbW-1:0] mem_wstrb_o,
    output logic mem_wlast_o,
    output logic mem_wuser_o,
    input logic mem_bvalid_i,
    output logic mem_bready_o,
    input logic [MemIdW-1:0] mem_bid_i,
    input logic [1:0] mem_bresp_i,
    output logic mem_arvalid_o,
    input logic mem_arready_i,
    output logic [MemIdW-1:0] mem_arid_o,
    output logic [AddrW-1:0] mem_araddr_o,
    output logic [7:0] mem_arlen_o,
    output logic [2:0] mem_arsize_o,
    output logic [1:0] mem_arburst_o,
    output logic [MemUserW-1:0] mem_aruser_o,
    input logic mem_rvalid_i,
    output logic mem_rready_o,
    input logic [MemIdW-1:0] mem_rid_i,
    input logic [AxiDataW-1:0] mem_rdata_i,
    input logic [1:0] mem_rresp_i,
    input logic mem_rlast_i,
    input logic mem_ruser_i,

    output logic notice_valid_o,
    output notice_t notice_o,
    input logic notice_ready_i,

    input cfg_glb_t cfg_i,
    input logic part_wr_valid_i,
    input part_wr_t part_wr_i,
    input logic sreg_valid_i,
    input sreg_req_t sreg_i,
    output logic [31:0] sreg_rdata_o,
    output slice_irq_t irq_o,
    output logic init_done_o,

    input logic maint_start_i,
    input maint_cmd_t maint_cmd_i,
    output logic maint_done_o,
    output logic maint_err_o
);

  localparam int unsigned WordIdxW = $clog2(WordsPerLine);

  // tracker and tag pipeline
  logic init_done;
  logic tp_req_valid;
  tp_req_t tp_req;
  logic tp_req_ready;
  logic tp_rsp_valid;
  tp_rsp_t tp_rsp;
  tag_entry_t [NumWays-1:0] scan_row;
  busy_way_t [NumTrk-1:0] busy;
  logic vb_release;
  logic tag_err_valid;
  err_evt_t tag_err;
  logic occ_rd_valid;
  logic [PartW-1:0] occ_rd_part;
  logic [CapW-1:0] occ_rd_data;

  // data array
  logic dop_valid;
  data_op_t dop;
  logic dop_ready;
  logic hop_valid;
  data_op_t hop;
  logic hop_ready;
  logic devt_valid;
  data_evt_t devt;
  logic [WayW-1:0] devt_way;
  logic drsp_valid;
  line_rsp_t drsp;
  trk_id_t lcls_trk;
  logic [WordsPerLine-1:0] lcls_part;
  logic [WordsPerLine-1:0] lcls_empty;
  logic lrd_valid;
  trk_id_t lrd_trk;
  logic lrd_ready;
  code_line_t lrd_data;
  line_mask_t lrd_mask;
  logic [WordsPerLine-1:0] lrd_bad;
  logic lwr_valid;
  trk_id_t lwr_trk;
  code_line_t lwr_data;
  logic vwr_valid;
  victim_t vwr;
  logic data_err_valid;
  err_evt_t data_err;
  line_addr_t data_err_addr;

  // responses
  logic crsp_valid;
  line_rsp_t crsp;
  logic crsp_ready;
  logic lrsp_valid;
  line_rsp_t lrsp;
  logic lrsp_ready;
  logic lrsp_req_valid;
  lbuf_rsp_req_t lrsp_req;
  logic lrsp_req_ready;
  logic lrsp_read;
  trk_id_t lrsp_read_trk;
  logic [NumPorts-1:0] rsp_free;
  logic [NumPorts-1:0] grant_sent;
  trk_id_t [NumPorts-1:0] grant_sent_trk;

  // line buffer
  logic adm_valid;
  trk_id_t adm_trk;
  logic adm_wr_valid;
  trk_id_t adm_wr_trk;
  logic fbeat_valid;
  trk_id_t fbeat_trk;
  logic [WordIdxW-1:0] fbeat_word;
  logic [WordBits-1:0] fbeat_data;
  logic nrd_valid;
  trk_id_t nrd_trk;
  logic nrd_ready;
  logic nrd_done;
  code_line_t nrd_data;
  line_mask_t nrd_mask;
  logic [NumTrk-1:0] lbuf_poison;

  // memory side
  logic mreq_valid;
  mem_req_t mreq;
  logic mreq_ready;
  logic fevt_valid;
  fill_evt_t fevt;
  logic nreq_valid;
  nalloc_req_t nreq;
  logic nreq_ready;
  logic nevt_valid;
  nalloc_evt_t nevt;
  logic mrel_valid;
  line_addr_t mrel;
  line_addr_t lchk_addr;
  logic lchk_busy;
  logic lchk_marked;
  logic wb_ue_valid;
  line_addr_t wb_ue_addr;
  logic [31:0] marker_count;
  logic marker_overflow;
  logic marker_overflow_clear;

  // stash and counters
  logic stash_notice_valid;
  notice_t stash_notice;
  logic stash_drop;
  logic [31:0] stash_drop_count;
  logic [31:0] notice_drop_count;
  logic rsv_timeout;
  logic [31:0] rsv_timeout_count;

  // set-level operations
  logic sop_step_valid;
  sop_step_t sop_step;
  logic sop_step_ready;
  logic sop_step_done_valid;
  sop_step_t sop_step_done;
  logic sop_open_valid;
  logic [SopW-1:0] sop_open_slot;
  logic [SetW-1:0] sop_open_set;
  logic [NumSop-1:0] sop_active;
  logic [NumSop-1:0][SetW-1:0] sop_set;
  logic [NumSop-1:0] sop_older;
  logic sop_req_valid;
  tp_req_t sop_req;
  logic sop_req_ready;
  logic sop_dop_valid;
  data_op_t sop_dop;
  logic sop_dop_ready;
  logic maint_wr_busy;
  logic maint_wr_err;
  logic mrange_valid;
  line_addr_t mrange_first;
  line_addr_t mrange_last;

  dorl_trk u_trk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i(slice_id_i),
      .cfg_i(cfg_i),
      .init_done_i(init_done),
      .req_valid_i(req_valid_i),
      .req_i(req_i),
      .acc_trk_o(acc_trk_o),
      .acc_rsp_o(acc_rsp_o),
      .adm_valid_o(adm_valid),
      .adm_trk_o(adm_trk),
      .adm_wr_valid_o(adm_wr_valid),
      .adm_wr_trk_o(adm_wr_trk),
      .lbuf_poison_i(lbuf_poison),
      .tp_req_valid_o(tp_req_valid),
      .tp_req_o(tp_req),
      .tp_req_ready_i(tp_req_ready),
      .tp_rsp_valid_i(tp_rsp_valid),
      .tp_rsp_i(tp_rsp),
      .busy_o(busy),
      .dop_valid_o(dop_valid),
      .dop_o(dop),
      .dop_ready_i(dop_ready),
      .devt_valid_i(devt_valid),
      .devt_i(devt),
      .crsp_valid_o(crsp_valid),
      .crsp_o(crsp),
      .crsp_ready_i(crsp_ready),
      .lrsp_req_valid_o(lrsp_req_valid),
      .lrsp_req_o(lrsp_req),
      .lrsp_req_ready_i(lrsp_req_ready),
      .lrsp_read_i(lrsp_read),
      .lrsp_read_trk_i(lrsp_read_trk),
      .rsp_free_i(rsp_free),
      .grant_sent_i(grant_sent),
      .grant_sent_trk_i(grant_sent_trk),
      .mreq_valid_o(mreq_valid),
      .mreq_o(mreq),
      .mreq_ready_i(mreq_ready),
      .fevt_valid_i(fevt_valid),
      .fevt_i(fevt),
      .nreq_valid_o(nreq_valid),
      .nreq_o(nreq),
      .nreq_ready_i(nreq_ready),
      .nevt_valid_i(nevt_valid),
      .nevt_i(nevt),
      .mrel_valid_o(mrel_valid),
      .mrel_o(mrel),
      .notice_valid_o(stash_notice_valid),
      .notice_o(stash_notice),
      .stash_drop_o(stash_drop),
      .rsv_timeout_o(rsv_timeout),
      .rsv_timeout_count_o(rsv_timeout_count),
      .sop_open_valid_i(sop_open_valid),
      .sop_open_slot_i(sop_open_slot),
      .sop_open_set_i(sop_open_set),
      .sop_active_i(sop_active),
      .sop_set_i(sop_set),
      .sop_older_o(sop_older)
  );

  dorl_tagpipe u_tagpipe (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .part_wr_valid_i(part_wr_valid_i),
      .part_wr_i(part_wr_i),
      .tp_req_valid_i(tp_req_valid),
      .tp_req_i(tp_req),
      .tp_req_ready_o(tp_req_ready),
      .sop_req_valid_i(sop_req_valid),
      .sop_req_i(sop_req),
      .sop_req_ready_o(sop_req_ready),
      .maint_cmd_i(maint_cmd_i),
      .slice_id_i(slice_id_i),
      .tp_rsp_valid_o(tp_rsp_valid),
      .tp_rsp_o(tp_rsp),
      .scan_row_o(scan_row),
      .busy_i(busy),
      .hop_valid_o(hop_valid),
      .hop_o(hop),
      .hop_ready_i(hop_ready),
      .vb_release_i(vb_release),
      .tag_err_valid_o(tag_err_valid),
      .tag_err_o(tag_err),
      .occ_rd_valid_i(occ_rd_valid),
      .occ_rd_part_i(occ_rd_part),
      .occ_rd_data_o(occ_rd_data),
      .init_done_o(init_done)
  );


  dorl_data u_data (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i(slice_id_i),
      .hop_valid_i(hop_valid),
      .hop_i(hop),
      .hop_ready_o(hop_ready),
      .dop_valid_i(dop_valid),
      .dop_i(dop),
      .dop_ready_o(dop_ready),
      .sop_dop_valid_i(sop_dop_valid),
      .sop_dop_i(sop_dop),
      .sop_dop_ready_o(sop_dop_ready),
      .devt_valid_o(devt_valid),
      .devt_o(devt),
      .devt_way_o(devt_way),
      .drsp_valid_o(drsp_valid),
      .drsp_o(drsp),
      .lcls_trk_o(lcls_trk),
      .lcls_part_i(lcls_part),
      .lcls_empty_i(lcls_empty),
      .lrd_valid_o(lrd_valid),
      .lrd_trk_o(lrd_trk),
      .lrd_ready_i(lrd_ready),
      .lrd_data_i(lrd_data),
      .lrd_mask_i(lrd_mask),
      .lrd_bad_i(lrd_bad),
      .lwr_valid_o(lwr_valid),
      .lwr_trk_o(lwr_trk),
      .lwr_data_o(lwr_data),
      .vwr_valid_o(vwr_valid),
      .vwr_o(vwr),
      .data_err_valid_o(data_err_valid),
      .data_err_o(data_err),
      .data_err_addr_o(data_err_addr)
  );

  dorl_rspq u_rspq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .drsp_valid_i(drsp_valid),
      .drsp_i(drsp),
      .crsp_valid_i(crsp_valid),
      .crsp_i(crsp),
      .crsp_ready_o(crsp_ready),
      .lrsp_valid_i(lrsp_valid),
      .lrsp_i(lrsp),
      .lrsp_ready_o(lrsp_ready),
      .rsp_valid_o(rsp_valid_o),
      .rsp_o(rsp_o),
      .rsp_ready_i(rsp_ready_i),
      .rsp_free_o(rsp_free),
      .grant_sent_o(grant_sent),
      .grant_sent_trk_o(grant_sent_trk)
  );

  // The line buffer takes the registered admission. The admission of the cycle is only observed
  // by the tracker testbench and proofs.
  logic unused_adm;
  assign unused_adm = ^{adm_valid, adm_trk};

  dorl_lbuf u_lbuf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i(slice_id_i),
      .req_op_i(req_i.op),
      .req_data_i(req_i.data),
      .req_mask_i(req_i.mask),
      .adm_wr_valid_i(adm_wr_valid),
      .adm_wr_trk_i(adm_wr_trk),
      .fbeat_valid_i(fbeat_valid),
      .fbeat_trk_i(fbeat_trk),
      .fbeat_word_i(fbeat_word),
      .fbeat_data_i(fbeat_data),
      .fevt_valid_i(fevt_valid),
      .fevt_i(fevt),
      .lwr_valid_i(lwr_valid),
      .lwr_trk_i(lwr_trk),
      .lwr_data_i(lwr_data),
      .lcls_trk_i(lcls_trk),
      .lcls_part_o(lcls_part),
      .lcls_empty_o(lcls_empty),
      .lrd_valid_i(lrd_valid),
      .lrd_trk_i(lrd_trk),
      .lrd_ready_o(lrd_ready),
      .lrd_data_o(lrd_data),
      .lrd_mask_o(lrd_mask),
      .lrd_bad_o(lrd_bad),
      .nrd_valid_i(nrd_valid),
      .nrd_trk_i(nrd_trk),
      .nrd_ready_o(nrd_ready),
      .nrd_done_o(nrd_done),
      .nrd_data_o(nrd_data),
      .nrd_mask_o(nrd_mask),
      .lrsp_req_valid_i(lrsp_req_valid),
      .lrsp_req_i(lrsp_req),
      .lrsp_req_ready_o(lrsp_req_ready),
      .lrsp_read_o(lrsp_read),
      .lrsp_read_trk_o(lrsp_read_trk),
      .lrsp_valid_o(lrsp_valid),
      .lrsp_o(lrsp),
      .lrsp_ready_i(lrsp_ready),
      .line_poison_o(lbuf_poison)
  );

  dorl_mem u_mem (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .mreq_valid_i(mreq_valid),
      .mreq_i(mreq),
      .mreq_ready_o(mreq_ready),
      .lchk_addr_o(lchk_addr),
      .lchk_busy_i(lchk_busy),
      .lchk_marked_i(lchk_marked),
      .mem_arvalid_o(mem_arvalid_o),
      .mem_arready_i(mem_arready_i),
      .mem_arid_o(mem_arid_o),
      .mem_araddr_o(mem_araddr_o),
      .mem_arlen_o(mem_arlen_o),
      .mem_arsize_o(mem_arsize_o),
      .mem_arburst_o(mem_arburst_o),
      .mem_aruser_o(mem_aruser_o),
      .mem_rvalid_i(mem_rvalid_i),
      .mem_rready_o(mem_rready_o),
      .mem_rid_i(mem_rid_i),
      .mem_rdata_i(mem_rdata_i),
      .mem_rresp_i(mem_rresp_i),
      .mem_rlast_i(mem_rlast_i),
      .mem_ruser_i(mem_ruser_i),
      .fbeat_valid_o(fbeat_valid),
      .fbeat_trk_o(fbeat_trk),
      .fbeat_word_o(fbeat_word),
      .fbeat_data_o(fbeat_data),
      .fevt_valid_o(fevt_valid),
      .fevt_o(fevt)
  );

  dorl_evict u_evict (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .vwr_valid_i(vwr_valid),
      .vwr_i(vwr),
      .nreq_valid_i(nreq_valid),
      .nreq_i(nreq),
      .nreq_ready_o(nreq_ready),
      .nevt_valid_o(nevt_valid),
      .nevt_o(nevt),
      .nrd_valid_o(nrd_valid),
      .nrd_trk_o(nrd_trk),
      .nrd_ready_i(nrd_ready),
      .nrd_done_i(nrd_done),
      .nrd_data_i(nrd_data),
      .nrd_mask_i(nrd_mask),
      .vb_release_o(vb_release),
      .mrel_valid_i(mrel_valid),
      .mrel_i(mrel),
      .mrange_valid_i(mrange_valid),
      .mrange_first_i(mrange_first),
      .mrange_last_i(mrange_last),
      .maint_wr_busy_o(maint_wr_busy),
      .maint_wr_err_o(maint_wr_err),
      .lchk_addr_i(lchk_addr),
      .lchk_busy_o(lchk_busy),
      .lchk_marked_o(lchk_marked),
      .mem_awvalid_o(mem_awvalid_o),
      .mem_awready_i(mem_awready_i),
      .mem_awid_o(mem_awid_o),
      .mem_awaddr_o(mem_awaddr_o),
      .mem_awlen_o(mem_awlen_o),
      .mem_awsize_o(mem_awsize_o),
      .mem_awburst_o(mem_awburst_o),
      .mem_awuser_o(mem_awuser_o),
      .mem_wvalid_o(mem_wvalid_o),
      .mem_wready_i(mem_wready_i),
      .mem_wdata_o(mem_wdata_o),
      .mem_wstrb_o(mem_wstrb_o),
      .mem_wlast_o(mem_wlast_o),
      .mem_wuser_o(mem_wuser_o),
      .mem_bvalid_i(mem_bvalid_i),
      .mem_bready_o(mem_bready_o),
      .mem_bid_i(mem_bid_i),
      .mem_bresp_i(mem_bresp_i),
      .wb_ue_valid_o(wb_ue_valid),
      .wb_ue_addr_o(wb_ue_addr),
      .marker_count_o(marker_count),
      .marker_overflow_o(marker_overflow),
      .marker_overflow_clear_i(marker_overflow_clear)
  );

  dorl_stash u_stash (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .notice_valid_i(stash_notice_valid),
      .notice_i(stash_notice),
      .stash_drop_i(stash_drop),
      .notice_valid_o(notice_valid_o),
      .notice_o(notice_o),
      .notice_ready_i(notice_ready_i),
      .stash_drop_count_o(stash_drop_count),
      .notice_drop_count_o(notice_drop_count)
  );

  dorl_sop u_sop (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i(slice_id_i),
      .maint_start_i(maint_start_i),
      .maint_cmd_i(maint_cmd_i),
      .step_valid_i(sop_step_valid),
      .step_i(sop_step),
      .step_ready_o(sop_step_ready),
      .step_done_valid_o(sop_step_done_valid),
      .step_done_o(sop_step_done),
      .sop_open_valid_o(sop_open_valid),
      .sop_open_slot_o(sop_open_slot),
      .sop_open_set_o(sop_open_set),
      .sop_active_o(sop_active),
      .sop_set_o(sop_set),
      .sop_older_i(sop_older),
      .sop_req_valid_o(sop_req_valid),
      .sop_req_o(sop_req),
      .sop_req_ready_i(sop_req_ready),
      .tp_rsp_valid_i(tp_rsp_valid),
      .tp_rsp_i(tp_rsp),
      .scan_row_i(scan_row),
      .sop_dop_valid_o(sop_dop_valid),
      .sop_dop_o(sop_dop),
      .sop_dop_ready_i(sop_dop_ready),
      .devt_valid_i(devt_valid),
      .devt_i(devt),
      .devt_way_i(devt_way),
      .mrange_valid_o(mrange_valid),
      .mrange_first_o(mrange_first),
      .mrange_last_o(mrange_last)
  );

  dorl_ras u_ras (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i(slice_id_i),
      .cfg_i(cfg_i),
      .init_done_i(init_done),
      .data_err_valid_i(data_err_valid),
      .data_err_i(data_err),
      .data_err_addr_i(data_err_addr),
      .tag_err_valid_i(tag_err_valid),
      .tag_err_i(tag_err),
      .ue_valid_i(wb_ue_valid),
      .ue_addr_i(wb_ue_addr),
      .rsv_timeout_i(rsv_timeout),
      .rsv_timeout_count_i(rsv_timeout_count),
      .stash_drop_count_i(stash_drop_count),
      .notice_drop_count_i(notice_drop_count),
      .marker_count_i(marker_count),
      .marker_overflow_i(marker_overflow),
      .marker_overflow_clear_o(marker_overflow_clear),
      .maint_start_i(maint_start_i),
      .maint_cmd_i(maint_cmd_i),
      .maint_wr_busy_i(maint_wr_busy),
      .maint_wr_err_i(maint_wr_err),
      .maint_done_o(maint_done_o),
      .maint_err_o(maint_err_o),
      .step_valid_o(sop_step_valid),
      .step_o(sop_step),
      .step_ready_i(sop_step_ready),
      .step_done_valid_i(sop_step_done_valid),
      .step_done_i(sop_step_done),
      .occ_rd_valid_o(occ_rd_valid),
      .occ_rd_part_o(occ_rd_part),
      .occ_rd_data_i(occ_rd_data),
      .sreg_valid_i(sreg_valid_i),
      .sreg_i(sreg_i),
      .sreg_rdata_o(sreg_rdata_o),
      .irq_o(irq_o)
  );

  assign init_done_o = init_done;

endmodule
