`include "dorl_assert.svh"

module dorl_ingress_axi_port
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic awvalid_i,
    output logic awready_o,
    input logic [SubIdW-1:0] awid_i,
    input logic [AddrW-1:0] awaddr_i,
    input logic [7:0] awlen_i,
    input logic [2:0] awsize_i,
    input logic [1:0] awburst_i,
    input logic [AxUserW-1:0] awuser_i,

    input logic wvalid_i,
    output logic wready_o,
    input logic [AxiDataW-1:0] wdata_i,
    input logic [AxiStrbW-1:0] wstrb_i,
    input logic wlast_i,
    input logic wuser_i,

    output logic bvalid_o,
    input logic bready_i,
    output logic [SubIdW-1:0] bid_o,
    output logic [1:0] bresp_o,

    input logic arvalid_i,
    output logic arready_o,
    input logic [SubIdW-1:0] arid_i,
    input logic [AddrW-1:0] araddr_i,
    input logic [7:0] arlen_i,
    input logic [2:0] arsize_i,
    input logic [1:0] arburst_i,
    input logic [AxUserW-1:0] aruser_i,

    output logic rvalid_o,
    input logic rready_i,
    output logic [SubIdW-1:0] rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [1:0] rresp_o,
    output logic rlast_o,
    output logic ruser_o,

    output logic req_valid_o,
    output line_req_t req_o,
    input logic req_ready_i,

    input logic rsp_valid_i,
    input line_rsp_t rsp_i,
    output logic rsp_ready_o,

    input logic [PartW:0] part_count_i,
    input logic init_done_i
);

  // write bursts between AW and B, per port
  localparam int unsigned WrBursts = 16;
  localparam int unsigned WrTagW = $clog2(WrBursts);
  localparam int unsigned BeatW = 9;
  localparam int unsigned RobSlotW = $clog2(RobLines);

  logic ar_item_valid;
  logic [SubIdW-1:0] ar_item_id;
  logic ar_item_tag;
  line_addr_t ar_item_line;
  logic [LineOffW-1:0] ar_item_off;
  logic [2:0] ar_item_size;
  logic [LineOffW-1:0] ar_item_wrap;
  logic [BeatW-1:0] ar_item_beats;
  logic ar_item_last;
  logic ar_item_refused;
  logic ar_item_held;
  logic ar_item_revisit;
  logic [PartW-1:0] ar_item_part;
  logic [2:0] ar_item_op;
  logic ar_item_stash;
  logic [StashTgtW-1:0] ar_item_stash_tgt;
  logic ar_item_done;
  logic ar_accept;
  logic ar_valid_next;
  line_addr_t ar_line_next;
  logic [PartW-1:0] ar_part_next;

  logic aw_accept;
  logic [WrTagW-1:0] aw_tag;
  logic aw_room;
  logic aw_item_valid;
  logic [SubIdW-1:0] aw_item_id;
  logic [WrTagW-1:0] aw_item_tag;
  line_addr_t aw_item_line;
  logic [LineOffW-1:0] aw_item_off;
  logic [2:0] aw_item_size;
  logic [LineOffW-1:0] aw_item_wrap;
  logic [BeatW-1:0] aw_item_beats;
  logic aw_item_last;
  logic aw_item_refused;
  logic aw_item_held;
  logic aw_item_revisit;
  logic [PartW-1:0] aw_item_part;
  logic [2:0] aw_item_op;
  logic aw_item_stash;
  logic [StashTgtW-1:0] aw_item_stash_tgt;
  logic aw_valid_next;
  line_addr_t aw_line_next;
  logic [PartW-1:0] aw_part_next;
  logic w_beat_done;

  logic rreq_valid;
  line_req_t rreq;
  line_req_t rreq_next;
  logic rreq_ready;
  logic wreq_valid;
  line_req_t wreq;
  line_req_t wreq_next;
  logic wreq_ready;

  logic form_valid;
  logic [WrTagW-1:0] form_tag;
  logic wdone_valid;
  logic [WrTagW-1:0] wdone_tag;
  logic wdone_refused;

  logic rsp_write;
  logic form_valid_q;
  logic [WrTagW-1:0] form_tag_q;
  logic wdone_valid_q;
  logic [WrTagW-1:0] wdone_tag_q;
  logic wdone_refused_q;
  logic cpl_valid_q;
  logic [WrTagW-1:0] cpl_tag_q;
  rsp_status_e cpl_status_q;
  logic ar_refused_next;
  logic ar_revisit_next;
  logic aw_refused_next;
  logic aw_revisit_next;
  logic rreq_valid_next;
  logic wreq_valid_next;
  logic offer_valid_q;
  logic offer_write_q;
  logic offer_write_d;
  line_req_t offer_d;
  line_req_t offer_q;
  line_req_t offer_read;
  logic prefer_write_q;
  logic prefer_write;
  logic pick_write;
  logic unused_bits;

  // read bursts
  dorl_ingress_axi_burst #(
      .IsWrite  (1'b0),
      .BurstTagW(1)
  ) u_ar (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ax_valid_i(arvalid_i),
      .ax_ready_o(arready_o),
      .ax_id_i(arid_i),
      .ax_addr_i(araddr_i),
      .ax_len_i(arlen_i),
      .ax_size_i(arsize_i),
      .ax_burst_i(arburst_i),
      .ax_user_i(aruser_i),
      .ax_tag_i(1'b0),
      .room_i(1'b1),
      .accept_o(ar_accept),
      .item_valid_o(ar_item_valid),
      .item_id_o(ar_item_id),
      .item_tag_o(ar_item_tag),
      .item_line_o(ar_item_line),
      .item_off_o(ar_item_off),
      .item_size_o(ar_item_size),
      .item_wrap_o(ar_item_wrap),
      .item_beats_o(ar_item_beats),
      .item_last_o(ar_item_last),
      .item_refused_o(ar_item_refused),
      .item_held_o(ar_item_held),
      .item_revisit_o(ar_item_revisit),
      .item_part_o(ar_item_part),
      .item_op_o(ar_item_op),
      .item_stash_o(ar_item_stash),
      .item_stash_tgt_o(ar_item_stash_tgt),
      .item_done_i(ar_item_done),
      .beat_done_i(1'b0),
      .valid_next_o(ar_valid_next),
      .refused_next_o(ar_refused_next),
      .revisit_next_o(ar_revisit_next),
      .line_next_o(ar_line_next),
      .part_next_o(ar_part_next),
      .part_count_i(part_count_i),
      .init_done_i(init_done_i)
  );

  dorl_ingress_axi_rd u_rd (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .item_valid_i(ar_item_valid),
      .item_valid_next_i(ar_valid_next),
      .item_refused_next_i(ar_refused_next),
      .item_revisit_next_i(ar_revisit_next),
      .item_line_next_i(ar_line_next),
      .item_part_next_i(ar_part_next),
      .item_id_i(ar_item_id),
      .item_line_i(ar_item_line),
      .item_off_i(ar_item_off),
      .item_size_i(ar_item_size),
      .item_wrap_i(ar_item_wrap),
      .item_beats_i(ar_item_beats),
      .item_last_i(ar_item_last),
      .item_refused_i(ar_item_refused),
      .item_held_i(ar_item_held),
      .item_revisit_i(ar_item_revisit),
      .item_part_i(ar_item_part),
      .item_done_o(ar_item_done),
      .rreq_valid_o(rreq_valid),
      .rreq_valid_next_o(rreq_valid_next),
      .rreq_o(rreq),
      .rreq_next_o(rreq_next),
      .rreq_ready_i(rreq_ready),
      .rsp_valid_i(rsp_valid_i && !rsp_write),
      .rsp_slot_i(rsp_i.txn[RobSlotW-1:0]),
      .rsp_data_i(rsp_i.data),
      .rsp_bad_i(rsp_i.poison || (rsp_i.status != StsOk)),
      .rvalid_o(rvalid_o),
      .rready_i(rready_i),
      .rid_o(rid_o),
      .rdata_o(rdata_o),
      .rresp_o(rresp_o),
      .rlast_o(rlast_o),
      .ruser_o(ruser_o)
  );

  // write bursts
  dorl_ingress_axi_burst #(
      .IsWrite  (1'b1),
      .BurstTagW(WrTagW)
  ) u_aw (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ax_valid_i(awvalid_i),
      .ax_ready_o(awready_o),
      .ax_id_i(awid_i),
      .ax_addr_i(awaddr_i),
      .ax_len_i(awlen_i),
      .ax_size_i(awsize_i),
      .ax_burst_i(awburst_i),
      .ax_user_i(awuser_i),
      .ax_tag_i(aw_tag),
      .room_i(aw_room),
      .accept_o(aw_accept),
      .item_valid_o(aw_item_valid),
      .item_id_o(aw_item_id),
      .item_tag_o(aw_item_tag),
      .item_line_o(aw_item_line),
      .item_off_o(aw_item_off),
      .item_size_o(aw_item_size),
      .item_wrap_o(aw_item_wrap),
      .item_beats_o(aw_item_beats),
      .item_last_o(aw_item_last),
      .item_refused_o(aw_item_refused),
      .item_held_o(aw_item_held),
      .item_revisit_o(aw_item_revisit),
      .item_part_o(aw_item_part),
      .item_op_o(aw_item_op),
      .item_stash_o(aw_item_stash),
      .item_stash_tgt_o(aw_item_stash_tgt),
      .item_done_i(1'b0),
      .beat_done_i(w_beat_done),
      .valid_next_o(aw_valid_next),
      .refused_next_o(aw_refused_next),
      .revisit_next_o(aw_revisit_next),
      .line_next_o(aw_line_next),
      .part_next_o(aw_part_next),
      .part_count_i(part_count_i),
      .init_done_i(init_done_i)
  );

  dorl_ingress_axi_wr #(
      .BurstTagW(WrTagW)
  ) u_wr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .wvalid_i(wvalid_i),
      .wready_o(wready_o),
      .wdata_i(wdata_i),
      .wstrb_i(wstrb_i),
      .wlast_i(wlast_i),
      .wuser_i(wuser_i),
      .item_valid_i(aw_item_valid),
      .item_tag_i(aw_item_tag),
      .item_line_i(aw_item_line),
      .item_off_i(aw_item_off),
      .item_size_i(aw_item_size),
      .item_beats_i(aw_item_beats),
      .item_last_i(aw_item_last),
      .item_refused_i(aw_item_refused),
      .item_held_i(aw_item_held),
      .item_revisit_i(aw_item_revisit),
      .item_part_i(aw_item_part),
      .item_op_i(aw_item_op),
      .item_stash_i(aw_item_stash),
      .item_stash_tgt_i(aw_item_stash_tgt),
      .item_valid_next_i(aw_valid_next),
      .beat_done_o(w_beat_done),
      .wreq_valid_o(wreq_valid),
      .wreq_valid_next_o(wreq_valid_next),
      .wreq_o(wreq),
      .wreq_next_o(wreq_next),
      .wreq_ready_i(wreq_ready),
      .form_valid_o(form_valid),
      .form_tag_o(form_tag),
      .wdone_valid_o(wdone_valid),
      .wdone_tag_o(wdone_tag),
      .wdone_refused_o(wdone_refused),
      .init_done_i(init_done_i)
  );

  dorl_ingress_axi_b #(
      .Entries(WrBursts)
  ) u_b (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_i(aw_accept),
      .alloc_id_i(awid_i),
      .alloc_tag_o(aw_tag),
      .room_o(aw_room),
      .form_valid_i(form_valid_q),
      .form_tag_i(form_tag_q),
      .wdone_valid_i(wdone_valid_q),
      .wdone_tag_i(wdone_tag_q),
      .wdone_refused_i(wdone_refused_q),
      .cpl_valid_i(cpl_valid_q),
      .cpl_tag_i(cpl_tag_q),
      .cpl_status_i(cpl_status_q),
      .bvalid_o(bvalid_o),
      .bready_i(bready_i),
      .bid_o(bid_o),
      .bresp_o(bresp_o)
  );

  // Reads and writes take turns on the line request. The offer register is
  // loaded a cycle ahead from the read and write requests of the next cycle,
  // so the request leaves the port straight from flops. The choice is made
  // again in every cycle, also while the crossbar's skid register is full,
  // because the crossbar ignores the offer then and a line that became ready
  // meanwhile must still get its turn.
  assign pick_write = offer_write_q;
  assign req_valid_o = offer_valid_q;
  assign req_o = offer_q;
  assign rreq_ready = req_valid_o && req_ready_i && !pick_write;
  assign wreq_ready = req_valid_o && req_ready_i && pick_write;
  assign prefer_write = (req_valid_o && req_ready_i) ? !pick_write : prefer_write_q;
  assign offer_write_d = wreq_valid_next && (!rreq_valid_next || prefer_write);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q  <= 1'b0;
      offer_write_q  <= 1'b0;
      prefer_write_q <= 1'b0;
    end else begin
      offer_valid_q <= rreq_valid_next || wreq_valid_next;
      offer_write_q <= offer_write_d;
      if (req_valid_o && req_ready_i) begin
        prefer_write_q <= !pick_write;
      end
    end
  end

  // The slices read the data field of a write or stash only, as on the ring build, so the field
  // follows the write side in every cycle. This keeps the 550 data bits off the late choice
  // between read and write, which would otherwise fan out to the whole request.
  always_comb begin
    offer_d = offer_write_d ? wreq_next : rreq_next;
    offer_d.data = wreq_next.data;
  end

  always_ff @(posedge clk_i) begin
    offer_q <= offer_d;
  end

  // responses are never held, because each read line owns a buffer slot
  assign rsp_write   = rsp_i.txn[TxnW-1];
  assign rsp_ready_o = 1'b1;

  // Burst progress and write completions reach the pending-line counters a
  // cycle late, which keeps the counters off the beat count of the burst
  // splitter and off the crossbar register. The delay is the same for a
  // line formed and its burst done, so a burst is never seen complete early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      form_valid_q <= 1'b0;
      form_tag_q <= '0;
      wdone_valid_q <= 1'b0;
      wdone_tag_q <= '0;
      wdone_refused_q <= 1'b0;
      cpl_valid_q <= 1'b0;
      cpl_tag_q <= '0;
      cpl_status_q <= StsOk;
    end else begin
      form_valid_q <= form_valid;
      form_tag_q <= form_tag;
      wdone_valid_q <= wdone_valid;
      wdone_tag_q <= wdone_tag;
      wdone_refused_q <= wdone_refused;
      cpl_valid_q <= rsp_valid_i && rsp_write;
      if (rsp_valid_i && rsp_write) begin
        cpl_tag_q <= rsp_i.txn[WrTagW-1:0];
        cpl_status_q <= rsp_i.status;
      end
    end
  end

  always_comb begin
    offer_read = req_o;
    offer_read.data = '0;
  end

  assign unused_bits = ^{ar_item_tag, ar_item_op, ar_item_stash, ar_item_stash_tgt, ar_accept,
                         aw_refused_next, aw_revisit_next, aw_line_next, aw_part_next, aw_item_id,
                         aw_item_wrap, rsp_i.txn[TxnW-2:RobSlotW], rsp_i.kind, rsp_i.port,
                         rsp_i.src, rsp_i.slice};

  `DORL_ASSERT(req_kept, req_valid_o && !req_ready_i |=> req_valid_o)
  `DORL_ASSERT(offer_turn,
               req_valid_o |-> pick_write == (wreq_valid && (!rreq_valid || prefer_write_q)))
  `DORL_ASSERT(offer_matches, req_valid_o == (pick_write ? wreq_valid : rreq_valid))
  `DORL_ASSERT(offer_write_content, req_valid_o && pick_write |-> req_o == wreq)
  `DORL_ASSERT(offer_read_content, req_valid_o && !pick_write |-> offer_read == rreq)
  `DORL_ASSERT(offer_when_any, req_valid_o == (rreq_valid || wreq_valid))

  // a waiting line is passed by at most one line of the other kind
  `DORL_ASSERT(write_after_passing_read, rreq_ready && wreq_valid |=> req_valid_o && pick_write)
  `DORL_ASSERT(read_after_passing_write, wreq_ready && rreq_valid |=> req_valid_o && !pick_write)

  `DORL_ASSERT(req_admit_wait, req_valid_o |-> req_o.admit == AdmitWait)
  `DORL_ASSERT(rsp_kind_matches, rsp_valid_i |-> (rsp_i.kind == RspComp) == rsp_write)
  `DORL_ASSERT_KNOWN(req_ready_known, req_ready_i)

endmodule
