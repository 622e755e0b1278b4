module dorl_tagpipe_formal
  import dorl_pkg::*;
  import dorl_formal_pkg::*;
(
    input logic clk_i,
    input logic want_i,
    input logic [NumTrk-1:0] fill_i,
    input logic write_i,
    input logic set_i,
    input logic tag_bit_i,
    input logic [PartW-1:0] part_i
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned RowAddrW = SetW - 1;

  logic rst_ni;
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  logic req_valid;
  tp_req_t req;
  logic req_ready;
  logic rsp_valid;
  tp_rsp_t rsp;
  busy_way_t [NumTrk-1:0] busy;
  logic init_done;

  dorl_tagpipe u_dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i('0),
      .part_wr_valid_i(1'b0),
      .part_wr_i('0),
      .tp_req_valid_i(req_valid),
      .tp_req_i(req),
      .tp_req_ready_o(req_ready),
      .sop_req_valid_i(1'b0),
      .sop_req_i('0),
      .sop_req_ready_o(),
      .maint_cmd_i('0),
      .slice_id_i('0),
      .tp_rsp_valid_o(rsp_valid),
      .tp_rsp_o(rsp),
      .busy_i(busy),
      .hop_valid_o(),
      .hop_o(),
      .hop_ready_i(1'b1),
      .vb_release_i(1'b0),
      .tag_err_valid_o(),
      .tag_err_o(),
      .occ_rd_valid_i(1'b0),
      .occ_rd_part_i('0),
      .occ_rd_data_o(),
      .init_done_o(init_done)
  );

  // Trackers as the tag pipeline sees them: idle, waiting for a lookup result, or holding an
  // allocated way until its fill is answered. A lookup goes out only when no tracker of its
  // set waits for a result, which is the set order the trackers keep.
  typedef enum logic [1:0] {
    TrkIdle,
    TrkLookup,
    TrkAlloc,
    TrkFill
  } trk_e;

  trk_e [NumTrk-1:0] trk_q;
  logic [NumTrk-1:0][SetW-1:0] set_q;
  logic [NumTrk-1:0][TagW-1:0] tag_q;
  logic [NumTrk-1:0][WayW-1:0] way_q;
  logic [NumTrk-1:0] set_waits;
  logic [NumTrk-1:0] idle;
  logic [SetW-1:0] new_set;
  logic [TagW-1:0] new_tag;
  logic fill_valid;
  trk_id_t fill_trk;
  trk_id_t new_trk;
  logic new_valid;

  assign new_set = SetW'(set_i);
  assign new_tag = {tag_bit_i, (TagW - 1)'(0)};

  always_comb begin
    new_valid = 1'b0;
    new_trk = '0;
    fill_valid = 1'b0;
    fill_trk = '0;
    for (int n = NumTrk - 1; n >= 0; n--) begin
      set_waits[n] = (trk_q[n] == TrkLookup) && (set_q[n] == new_set);
      idle[n] = (trk_q[n] == TrkIdle);
      if (idle[n]) begin
        new_valid = 1'b1;
        new_trk   = trk_id_t'(n);
      end
      if (trk_q[n] == TrkAlloc && fill_i[n]) begin
        fill_valid = 1'b1;
        fill_trk   = trk_id_t'(n);
      end
    end
  end

  always_comb begin
    req = '0;
    req_valid = 1'b0;
    if (fill_valid) begin
      req_valid = 1'b1;
      req.kind  = TpFill;
      req.trk   = fill_trk;
      req.set   = set_q[fill_trk];
      req.tag   = tag_q[fill_trk];
      req.way   = way_q[fill_trk];
      req.state = TagValid;
      req.dirty = write_i;
      req.part  = part_i;
    end else if (want_i && new_valid && set_waits == '0) begin
      req_valid = 1'b1;
      req.kind = TpLookup;
      req.trk = new_trk;
      req.op = write_i ? OpWrite : OpRead;
      req.full = write_i;
      req.set = new_set;
      req.tag = new_tag;
      req.part = part_i;
    end
  end

  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      busy[n].valid = (trk_q[n] == TrkAlloc) || (trk_q[n] == TrkFill);
      busy[n].set   = set_q[n];
      busy[n].way   = way_q[n];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q <= '{default: TrkIdle};
      set_q <= '0;
      tag_q <= '0;
      way_q <= '0;
    end else begin
      if (req_valid && req_ready) begin
        trk_q[req.trk] <= (req.kind == TpFill) ? TrkFill : TrkLookup;
        set_q[req.trk] <= req.set;
        tag_q[req.trk] <= req.tag;
      end
      if (rsp_valid && 32'(rsp.trk) < NumTrk) begin
        if (trk_q[rsp.trk] == TrkFill) begin
          trk_q[rsp.trk] <= (rsp.result == TpReplay) ? TrkAlloc : TrkIdle;
        end else if (rsp.result == TpMissAlloc) begin
          trk_q[rsp.trk] <= TrkAlloc;
          way_q[rsp.trk] <= rsp.way;
        end else begin
          trk_q[rsp.trk] <= TrkIdle;
        end
      end
    end
  end

`ifdef CHECK_TAG_ONCE
  always_comb begin
    if (rst_ni) begin
      if (u_dut.gen_bank[0].req && u_dut.gen_bank[0].we) begin
        assert (!tag_twice(tag_row_t'(u_dut.gen_bank[0].wdata)));
      end
      if (u_dut.gen_bank[1].req && u_dut.gen_bank[1].we) begin
        assert (!tag_twice(tag_row_t'(u_dut.gen_bank[1].wdata)));
      end
    end
  end
`endif

`ifdef COVER_TAG
  always_comb begin
    if (rst_ni) cover (rsp_valid && rsp.result == TpHit);
  end
`endif

endmodule
