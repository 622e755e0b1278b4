`include "dorl_assert.svh"

module dorl_evict
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic vwr_valid_i,
    input victim_t vwr_i,

    input logic nreq_valid_i,
    input nalloc_req_t nreq_i,
    output logic nreq_ready_o,

    output logic nevt_valid_o,
    output nalloc_evt_t nevt_o,

    output logic nrd_valid_o,
    output trk_id_t nrd_trk_o,
    input logic nrd_ready_i,
    input logic nrd_done_i,
    input code_line_t nrd_data_i,
    input line_mask_t nrd_mask_i,

    output logic vb_release_o,

    input logic mrel_valid_i,
    input line_addr_t mrel_i,

    input logic mrange_valid_i,
    input line_addr_t mrange_first_i,
    input line_addr_t mrange_last_i,

    output logic maint_wr_busy_o,
    output logic maint_wr_err_o,

    input line_addr_t lchk_addr_i,
    output logic lchk_busy_o,
    output logic lchk_marked_o,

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

    output logic wb_ue_valid_o,
    output line_addr_t wb_ue_addr_o,

    output logic [31:0] marker_count_o,
    output logic marker_overflow_o,
    input logic marker_overflow_clear_i
);

  localparam int unsigned EntryW = CodeBits + WordBytes;
  localparam int unsigned MatchW = 12;
  localparam int unsigned FoldParts = (LineAddrW + MatchW - 1) / MatchW;
  localparam int unsigned IssueDepth = 4;

  typedef logic [VbW-1:0] vb_idx_t;
  typedef logic [MatchW-1:0] match_t;

  // Entries are matched on a fold of the line address. A false match merely delays a write or a
  // read miss and never reorders one.
  function automatic match_t fold(line_addr_t addr);
    logic [FoldParts*MatchW-1:0] padded;
    match_t folded;
    padded = (FoldParts * MatchW)'(addr);
    folded = '0;
    for (int k = 0; k < FoldParts; k++) begin
      folded ^= padded[k*MatchW+:MatchW];
    end
    return folded;
  endfunction

  // entry fields read by the B channel, the AW channel keeps its own
  typedef struct packed {
    line_addr_t addr;
    trk_id_t trk;
  } b_meta_t;

  // entry state
  logic [VbEntries-1:0] vb_valid_q;
  logic [VbEntries-1:0] vb_filled_q;
  logic [VbEntries-1:0] vb_issued_q;
  logic [VbEntries-1:0] vb_wait_q;
  logic [VbEntries-1:0] vb_tail_q;
  logic [VbEntries-1:0] vb_poison_q;
  logic [VbEntries-1:0] vb_maint_q;
  logic [VbEntries-1:0] vb_nalloc_q;
  match_t vb_match_q[VbEntries];
  vb_idx_t vb_pred_q[VbEntries];

  // allocation
  logic [VbEntries-1:0] free_vec;
  logic [VbEntries-1:0] live_vec;
  vb_idx_t alloc_idx;
  logic any_free;
  logic nreq_ready_q;
  logic nreq_fire;
  logic hold_valid_q;
  nalloc_req_t hold_q;
  logic hold_alloc;
  logic alloc;
  line_addr_t alloc_addr;
  match_t alloc_key;
  logic nrd_idle;
  logic [VbEntries-1:0] alloc_match;
  vb_idx_t alloc_pred;
  b_meta_t b_wdata;

  // no-allocate data
  logic nrd_req_valid_q;
  trk_id_t nrd_req_trk_q;
  vb_idx_t nrd_req_idx_q;
  logic nrd_wait_q;
  logic land_we;
  logic land_lost;
  logic ram_we;
  vb_idx_t ram_waddr;
  logic [WordsPerLine-1:0][EntryW-1:0] ram_wdata;

  // write address
  logic [VbEntries-1:0] ready_vec;
  logic [VbEntries-1:0] issue_gnt;
  vb_idx_t issue_idx;
  logic issue_fire;

  // write data
  logic wq_valid;
  vb_idx_t wq_idx;
  logic w_load;
  logic [WordsPerLine-1:0][EntryW-1:0] ram_rdata;
  logic unused_checks;

  // write response
  logic bready_q;
  logic b_fire;
  vb_idx_t b_idx;
  logic b_err;
  logic [VbEntries-1:0] b_free;
  b_meta_t b_meta;
  logic b_fire_q;
  logic b_nalloc_q;
  logic nevt_valid_q;
  nalloc_evt_t nevt_q;
  logic wb_ue_valid_q;
  line_addr_t wb_ue_addr_q;
  logic b_err_q;
  rsp_status_e b_status_q;
  logic maint_err_q;

  // poison markers
  logic mk_insert;
  logic mark_changing;

  // same-line check
  logic [VbEntries-1:0] lchk_vb_match;
  match_t lchk_key;
  logic lchk_hold_match;
  logic lchk_busy_q;
  logic maint_busy_q;

  // one allocation per cycle, and a victim never waits
  assign free_vec = ~vb_valid_q;
  assign any_free = |free_vec;

  always_comb begin
    alloc_idx = '0;
    for (int i = VbEntries - 1; i >= 0; i--) begin
      if (free_vec[i]) begin
        alloc_idx = vb_idx_t'(i);
      end
    end
  end

  // A no-allocate request is taken into a register on a registered ready and allocated from
  // there in a cycle without a victim, because a victim arrives without notice. The ready
  // register drives only the port, and the take uses the empty flag, which has the same value.
  assign nrd_idle = !nrd_req_valid_q && !nrd_wait_q;
  assign nreq_ready_o = nreq_ready_q;
  assign nreq_fire = nreq_valid_i && !hold_valid_q;
  assign hold_alloc = hold_valid_q && nrd_idle && any_free && !vwr_valid_i;
  assign alloc = vwr_valid_i || hold_alloc;
  assign alloc_addr = vwr_valid_i ? vwr_i.addr : hold_q.addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
      nreq_ready_q <= 1'b1;
    end else begin
      hold_valid_q <= nreq_fire || (hold_valid_q && !hold_alloc);
      nreq_ready_q <= !nreq_fire && !(hold_valid_q && !hold_alloc);
    end
  end

  always_ff @(posedge clk_i) begin
    if (nreq_fire) begin
      hold_q <= nreq_i;
    end
  end

  // a new entry waits on the youngest live entry for its line
  assign alloc_key = fold(alloc_addr);
  assign live_vec  = vb_valid_q & ~b_free;

  // at most one tail matches, so the index is an OR instead of a priority chain
  always_comb begin
    alloc_pred = '0;
    for (int i = 0; i < VbEntries; i++) begin
      alloc_match[i] = live_vec[i] && vb_tail_q[i] && (vb_match_q[i] == alloc_key);
      alloc_pred |= {VbW{alloc_match[i]}} & vb_idx_t'(i);
    end
  end

  // entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vb_valid_q  <= '0;
      vb_filled_q <= '0;
      vb_issued_q <= '0;
      vb_wait_q   <= '0;
      vb_tail_q   <= '0;
      vb_maint_q  <= '0;
      vb_nalloc_q <= '0;
    end else begin
      for (int i = 0; i < VbEntries; i++) begin
        if (b_free[i]) begin
          vb_valid_q[i] <= 1'b0;
          vb_tail_q[i]  <= 1'b0;
          vb_maint_q[i] <= 1'b0;
        end
        if (vb_wait_q[i] && b_fire && (vb_pred_q[i] == b_idx)) begin
          vb_wait_q[i] <= 1'b0;
        end
        if (issue_fire && issue_gnt[i]) begin
          vb_issued_q[i] <= 1'b1;
        end
        if (alloc && alloc_match[i]) begin
          vb_tail_q[i] <= 1'b0;
        end
      end
      if (land_we) begin
        vb_filled_q[nrd_req_idx_q] <= 1'b1;
      end
      if (alloc) begin
        vb_valid_q[alloc_idx]  <= 1'b1;
        vb_filled_q[alloc_idx] <= vwr_valid_i;
        vb_issued_q[alloc_idx] <= 1'b0;
        vb_wait_q[alloc_idx]   <= |alloc_match;
        vb_tail_q[alloc_idx]   <= 1'b1;
        vb_maint_q[alloc_idx]  <= vwr_valid_i && vwr_i.maint;
        vb_nalloc_q[alloc_idx] <= !vwr_valid_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      vb_match_q[alloc_idx]  <= alloc_key;
      vb_pred_q[alloc_idx]   <= alloc_pred;
      vb_poison_q[alloc_idx] <= vwr_valid_i ? vwr_i.poison : hold_q.poison;
    end
  end

  assign b_wdata = '{addr: alloc_addr, trk: hold_q.trk};

  dorl_ram_1r1w #(
      .Depth(VbEntries),
      .Width($bits(b_meta_t))
  ) u_b_meta (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(alloc),
      .waddr_i(alloc_idx),
      .wdata_i(b_wdata),
      .re_i(b_fire),
      .raddr_i(b_idx),
      .rdata_o(b_meta)
  );

  // No-allocate data from the line buffer lands when the line buffer marks it done, which can be
  // several cycles after the take. It is read again if it lands in the cycle of a victim.
  assign land_we   = nrd_done_i && !vwr_valid_i;
  assign land_lost = nrd_done_i && vwr_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nrd_req_valid_q <= 1'b0;
      nrd_wait_q <= 1'b0;
    end else begin
      if (hold_alloc || land_lost) begin
        nrd_req_valid_q <= 1'b1;
      end else if (nrd_ready_i) begin
        nrd_req_valid_q <= 1'b0;
      end
      if (nrd_req_valid_q && nrd_ready_i) begin
        nrd_wait_q <= 1'b1;
      end else if (nrd_done_i) begin
        nrd_wait_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (hold_alloc) begin
      nrd_req_trk_q <= hold_q.trk;
      nrd_req_idx_q <= alloc_idx;
    end
  end

  assign nrd_valid_o = nrd_req_valid_q;
  assign nrd_trk_o = nrd_req_trk_q;

  assign ram_we = vwr_valid_i || land_we;

  // a victim and a landing never write together, so the data is an AND-OR of the two
  assign ram_waddr = vwr_valid_i ? alloc_idx : nrd_req_idx_q;

  always_comb begin
    for (int w = 0; w < WordsPerLine; w++) begin
      ram_wdata[w][CodeBits-1:0] = ({CodeBits{vwr_valid_i}} & vwr_i.data[w])
          | ({CodeBits{land_we}} & nrd_data_i[w]);
      ram_wdata[w][EntryW-1:CodeBits] = {WordBytes{vwr_valid_i}}
          | ({WordBytes{land_we}} & nrd_mask_i[w*WordBytes+:WordBytes]);
    end
  end

  // entry data, one RAM per word, read together for the two beats of a line
  for (genvar w = 0; w < WordsPerLine; w++) begin : gen_word
    dorl_ram_1r1w #(
        .Depth(VbEntries),
        .Width(EntryW),
        .Kind (5)
    ) u_ram (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .we_i(ram_we),
        .waddr_i(ram_waddr),
        .wdata_i(ram_wdata[w]),
        .re_i(w_load),
        .raddr_i(wq_idx),
        .rdata_o(ram_rdata[w])
    );
  end

  // write address
  dorl_evict_aw #(
      .IssueDepth(IssueDepth)
  ) u_aw (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_i(alloc),
      .alloc_idx_i(alloc_idx),
      .alloc_addr_i(alloc_addr),
      .alloc_part_i(vwr_valid_i ? vwr_i.part : hold_q.part),
      .ready_i(ready_vec),
      .issue_fire_o(issue_fire),
      .issue_gnt_o(issue_gnt),
      .issue_idx_o(issue_idx),
      .line_valid_o(wq_valid),
      .line_idx_o(wq_idx),
      .line_read_i(w_load),
      .mem_awvalid_o(mem_awvalid_o),
      .mem_awready_i(mem_awready_i),
      .mem_awid_o(mem_awid_o),
      .mem_awaddr_o(mem_awaddr_o),
      .mem_awlen_o(mem_awlen_o),
      .mem_awsize_o(mem_awsize_o),
      .mem_awburst_o(mem_awburst_o),
      .mem_awuser_o(mem_awuser_o)
  );

  assign ready_vec = vb_valid_q & vb_filled_q & ~vb_issued_q & ~vb_wait_q;

  // W beats, from a register of their own
  dorl_evict_w u_w (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .line_valid_i(wq_valid),
      .line_poison_i(vb_poison_q[wq_idx]),
      .line_read_o(w_load),
      .line_data_i(ram_rdata),
      .mem_wvalid_o(mem_wvalid_o),
      .mem_wready_i(mem_wready_i),
      .mem_wdata_o(mem_wdata_o),
      .mem_wstrb_o(mem_wstrb_o),
      .mem_wlast_o(mem_wlast_o),
      .mem_wuser_o(mem_wuser_o)
  );

  // write responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

  assign mem_bready_o = bready_q;
  assign unused_checks = ^{mem_bid_i[MemIdW-1:VbW]};
  assign b_fire = mem_bvalid_i && bready_q;
  assign b_idx = vb_idx_t'(mem_bid_i);
  assign b_err = (mem_bresp_i != AxiOkay);

  always_comb begin
    b_free = '0;
    if (b_fire) begin
      b_free[b_idx] = 1'b1;
    end
  end

  // The entry's address and tracker come from the meta RAM one cycle after the response. The
  // write done event and the failed write toward dorl_ras are registered once more from there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_fire_q <= 1'b0;
      b_nalloc_q <= 1'b0;
      nevt_valid_q <= 1'b0;
      b_err_q <= 1'b0;
      wb_ue_valid_q <= 1'b0;
      maint_err_q <= 1'b0;
    end else begin
      b_fire_q <= b_fire;
      b_nalloc_q <= b_fire && vb_nalloc_q[b_idx];
      nevt_valid_q <= b_nalloc_q;
      b_err_q <= b_fire && b_err;
      wb_ue_valid_q <= b_err_q;
      maint_err_q <= b_fire && b_err && vb_maint_q[b_idx];
    end
  end

  always_ff @(posedge clk_i) begin
    nevt_q <= '{trk: b_meta.trk, status: b_status_q};
    wb_ue_addr_q <= b_meta.addr;
  end

  always_ff @(posedge clk_i) begin
    if (b_fire) begin
      unique case (mem_bresp_i)
        AxiOkay:   b_status_q <= StsOk;
        AxiDecErr: b_status_q <= StsDecErr;
        default:   b_status_q <= StsSlvErr;
      endcase
    end
  end

  assign vb_release_o = b_fire_q;
  assign nevt_valid_o = nevt_valid_q;
  assign nevt_o = nevt_q;
  assign wb_ue_valid_o = wb_ue_valid_q;
  assign wb_ue_addr_o = wb_ue_addr_q;

  // maintenance writes, busy registered from the entry state of the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_busy_q <= 1'b0;
    end else begin
      maint_busy_q <= (|(vb_valid_q & vb_maint_q & ~b_free)) || (vwr_valid_i && vwr_i.maint);
    end
  end

  assign maint_wr_busy_o = maint_busy_q;
  assign maint_wr_err_o = maint_err_q;

  // poison markers for failed write-backs and no-allocate writes
  assign mk_insert = b_err_q;

  dorl_evict_mark u_mark (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .insert_valid_i(mk_insert),
      .insert_addr_i(b_meta.addr),
      .mrel_valid_i(mrel_valid_i),
      .mrel_i(mrel_i),
      .mrange_valid_i(mrange_valid_i),
      .mrange_first_i(mrange_first_i),
      .mrange_last_i(mrange_last_i),
      .overflow_clear_i(marker_overflow_clear_i),
      .lchk_addr_i(lchk_addr_i),
      .lchk_changing_o(mark_changing),
      .lchk_marked_o(lchk_marked_o),
      .marker_count_o(marker_count_o),
      .marker_overflow_o(marker_overflow_o)
  );

  // Same-line check for the memory port's candidate, answered one cycle later. Any change of
  // the markers or of a matching entry in the cycle of the check makes the answer busy, so the
  // candidate is checked again. A no-allocate write waiting in its register counts as an entry.
  assign lchk_key = fold(lchk_addr_i);
  assign lchk_hold_match = hold_valid_q && (fold(hold_q.addr) == lchk_key);

  always_comb begin
    for (int i = 0; i < VbEntries; i++) begin
      lchk_vb_match[i] = vb_valid_q[i] && (vb_match_q[i] == lchk_key);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lchk_busy_q <= 1'b0;
    end else begin
      lchk_busy_q <= mark_changing || (|lchk_vb_match) || lchk_hold_match
          || (alloc && (alloc_key == lchk_key));
    end
  end

  assign lchk_busy_o = lchk_busy_q;

  `DORL_ASSERT_KNOWN(vwr_valid_known, vwr_valid_i)
  `DORL_ASSERT_KNOWN(nreq_valid_known, nreq_valid_i)
  `DORL_ASSERT_KNOWN(bvalid_known, mem_bvalid_i)
  `DORL_ASSERT_KNOWN(nrd_ready_known, nrd_ready_i)
  `DORL_ASSERT(vwr_has_entry, vwr_valid_i |-> any_free)
  `DORL_ASSERT(nreq_held, nreq_valid_i && !nreq_ready_o |=> nreq_valid_i && $stable(nreq_i))
  `DORL_ASSERT(nreq_ready_when_empty, nreq_ready_q == !hold_valid_q)
  `DORL_ASSERT(maint_busy_matches, maint_busy_q == |(vb_valid_q & vb_maint_q))
  `DORL_ASSERT(nrd_held, nrd_valid_o && !nrd_ready_i |=> nrd_valid_o && $stable(nrd_trk_o))
  `DORL_ASSERT(bid_in_range, b_fire |-> (32'(mem_bid_i) < VbEntries))
  `DORL_ASSERT(b_for_issued, b_fire |-> vb_valid_q[b_idx] && vb_issued_q[b_idx])
  `DORL_ASSERT(one_nrd_in_flight, !(nrd_req_valid_q && nrd_wait_q))
  `DORL_ASSERT(nrd_done_awaited, nrd_done_i |-> nrd_wait_q)
  `DORL_ASSERT(issue_not_waiting, issue_fire |-> !vb_wait_q[issue_idx])
  `DORL_ASSERT(one_tail_per_line, alloc |-> $onehot0(alloc_match))
  `DORL_ASSERT(maint_busy_after_write, vwr_valid_i && vwr_i.maint |=> maint_wr_busy_o)
  `DORL_ASSERT(maint_err_from_maint, maint_wr_err_o |-> b_err_q)

endmodule
