module dorl_tagpipe_cover
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic part_wr_valid_i,
    input part_wr_t part_wr_i,
    input logic tp_req_valid_i,
    input tp_req_t tp_req_i,
    input logic tp_req_ready_o,
    input logic sop_req_valid_i,
    input tp_req_t sop_req_i,
    input logic sop_req_ready_o,
    input logic tp_rsp_valid_o,
    input tp_rsp_t tp_rsp_o,
    input logic tag_err_valid_o,
    input err_evt_t tag_err_o
);

  // Events of one set count as meeting when they are this many cycles apart or closer. A lookup
  // that finds a bad entry is replayed after the repair, so its hit can come well after the report.
  localparam int unsigned NearCycles = 256;
  localparam int unsigned RaceCycles = 128;

  logic [31:0] now_q;
  logic [NumParts-1:0][NumWays-1:0] mask_q;
  logic [2**TrkW-1:0][SetW-1:0] set_q;
  logic [2**TrkW-1:0][PartW-1:0] part_q;
  logic [2**TrkW-1:0] fill_q;
  logic lookup;
  logic fill;
  logic allocated;

  assign lookup = tp_req_valid_i && tp_req_ready_o && tp_req_i.kind == TpLookup;
  assign fill = tp_req_valid_i && tp_req_ready_o && tp_req_i.kind == TpFill;
  assign allocated = tp_rsp_valid_o && tp_rsp_o.result == TpMissAlloc;

  // way masks, lookups and fills in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      mask_q <= '1;
      fill_q <= '0;
    end else begin
      now_q <= now_q + 1;
      if (part_wr_valid_i) begin
        mask_q[part_wr_i.idx] <= part_wr_i.mask;
      end
      if (allocated) begin
        fill_q[tp_rsp_o.trk] <= 1'b1;
      end
      if (fill) begin
        fill_q[tp_req_i.trk] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup) begin
      set_q[tp_req_i.trk] <= tp_req_i.set;
      part_q[tp_req_i.trk] <= tp_req_i.part;
    end
  end

  // mask writes under fills
  logic shrink;
  logic [NumWays-1:0] old_mask;
  logic fill_any;
  logic fill_same_part;

  assign old_mask = mask_q[part_wr_i.idx];
  assign shrink = part_wr_valid_i && (old_mask & ~part_wr_i.mask) != '0;

  always_comb begin
    fill_any = 1'b0;
    fill_same_part = 1'b0;
    for (int t = 0; t < 2 ** TrkW; t++) begin
      if (fill_q[t]) begin
        fill_any = 1'b1;
        if (part_q[t] == part_wr_i.idx) begin
          fill_same_part = 1'b1;
        end
      end
    end
  end

  cov_mask_change_fill: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                        part_wr_valid_i && part_wr_i.mask != old_mask && fill_any);
  cov_mask_shrink_fill: cover property (@(posedge clk_i) disable iff (!rst_ni) shrink && fill_same_part);

  // stash into a partition without ways
  logic stash;

  assign stash = lookup && tp_req_i.op == OpStash;

  cov_stash_zero_ways: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                       stash && mask_q[tp_req_i.part] == '0);

  // uncorrectable tag error in the set of a hit
  logic hit;
  logic tag_ue;
  logic [SetW-1:0] hit_set;
  logic [SetW-1:0] hit_set_q;
  logic [SetW-1:0] ue_set_q;
  logic [31:0] hit_time_q;
  logic [31:0] ue_time_q;
  logic hit_seen_q;
  logic ue_seen_q;

  assign hit = tp_rsp_valid_o && tp_rsp_o.result == TpHit && 32'(tp_rsp_o.trk) < NumTrk;
  assign hit_set = set_q[tp_rsp_o.trk];
  assign tag_ue = tag_err_valid_o && tag_err_o.cls == ErrTagUe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_seen_q <= 1'b0;
      ue_seen_q <= 1'b0;
      hit_set_q <= '0;
      ue_set_q <= '0;
      hit_time_q <= '0;
      ue_time_q <= '0;
    end else begin
      if (hit) begin
        hit_seen_q <= 1'b1;
        hit_set_q <= hit_set;
        hit_time_q <= now_q;
      end
      if (tag_ue) begin
        ue_seen_q <= 1'b1;
        ue_set_q <= tag_err_o.set;
        ue_time_q <= now_q;
      end
    end
  end

  cov_tag_ue_hit: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                  (hit && tag_ue && hit_set == tag_err_o.set) ||
                                  (hit && ue_seen_q && hit_set == ue_set_q && now_q - ue_time_q <= NearCycles) ||
                                  (tag_ue && hit_seen_q && tag_err_o.set == hit_set_q &&
                                   now_q - hit_time_q <= NearCycles));

  // Stash during a partition flush, and a flush step in a set that took a stash during that flush.
  // Steps follow each other closely while a flush runs, so a flush counts as running until
  // RaceCycles after its last step.
  logic flush_step;
  logic flush_running;
  logic flush_seen_q;
  logic [31:0] flush_time_q;
  logic stash_open_q;
  logic [SetW-1:0] stash_set_q;

  assign flush_step = sop_req_valid_i && sop_req_ready_o && sop_req_i.source == SrcMaint &&
      sop_req_i.scope == ScopePart;
  assign flush_running = flush_seen_q && now_q - flush_time_q <= RaceCycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_seen_q <= 1'b0;
      flush_time_q <= '0;
      stash_open_q <= 1'b0;
      stash_set_q <= '0;
    end else begin
      if (flush_step) begin
        flush_seen_q <= 1'b1;
        flush_time_q <= now_q;
      end
      if (stash && flush_running) begin
        stash_open_q <= 1'b1;
        stash_set_q <= tp_req_i.set;
      end else if (!flush_running && !flush_step) begin
        stash_open_q <= 1'b0;
      end
    end
  end

  cov_flush_stash: cover property (@(posedge clk_i) disable iff (!rst_ni) stash && flush_running);
  cov_flush_stash_same_set: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                            flush_step && stash_open_q && sop_req_i.set == stash_set_q);

endmodule
