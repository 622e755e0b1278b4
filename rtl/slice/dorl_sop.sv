`include "dorl_assert.svh"

module dorl_sop
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,
    input logic maint_start_i,
    input maint_cmd_t maint_cmd_i,

    input logic step_valid_i,
    input sop_step_t step_i,
    output logic step_ready_o,
    output logic step_done_valid_o,
    output sop_step_t step_done_o,

    output logic sop_open_valid_o,
    output logic [SopW-1:0] sop_open_slot_o,
    output logic [SetW-1:0] sop_open_set_o,
    output logic [NumSop-1:0] sop_active_o,
    output logic [NumSop-1:0][SetW-1:0] sop_set_o,
    input logic [NumSop-1:0] sop_older_i,

    output logic sop_req_valid_o,
    output tp_req_t sop_req_o,
    input logic sop_req_ready_i,
    input logic tp_rsp_valid_i,
    input tp_rsp_t tp_rsp_i,
    input tag_entry_t [NumWays-1:0] scan_row_i,

    output logic sop_dop_valid_o,
    output data_op_t sop_dop_o,
    input logic sop_dop_ready_i,
    input logic devt_valid_i,
    input data_evt_t devt_i,
    input logic [WayW-1:0] devt_way_i,

    output logic mrange_valid_o,
    output line_addr_t mrange_first_o,
    output line_addr_t mrange_last_o
);

  localparam int unsigned ParkW = 3;
  localparam int unsigned ReadsW = $clog2(NumWays + 2);

  typedef enum logic [2:0] {
    SlotIdle,
    SlotOpen,
    SlotOlder,
    SlotScan,
    SlotStream,
    SlotDone
  } slot_phase_e;

  // tag stream of a scan or update, one request in flight
  typedef enum logic [1:0] {
    ReqIdle,
    ReqWant,
    ReqWait,
    ReqPark
  } req_state_e;

  typedef enum logic [1:0] {
    ReqScan,
    ReqWay,
    ReqUpdate
  } req_kind_e;

  function automatic logic [NumSop-1:0] first_slot(logic [NumSop-1:0] slots);
    logic [NumSop-1:0] pick;
    pick = '0;
    for (int s = NumSop - 1; s >= 0; s--) begin
      if (slots[s]) begin
        pick = '0;
        pick[s] = 1'b1;
      end
    end
    return pick;
  endfunction

  function automatic logic [SopW-1:0] slot_index(logic [NumSop-1:0] onehot);
    logic [SopW-1:0] index;
    index = '0;
    for (int s = 0; s < NumSop; s++) begin
      index |= onehot[s] ? SopW'(s) : '0;
    end
    return index;
  endfunction

  function automatic line_op_e line_op_of(maint_op_e op);
    unique case (op)
      MaintClean: return OpClean;
      MaintCleanInv: return OpCleanInv;
      default: return OpInv;
    endcase
  endfunction

  // slots
  slot_phase_e phase_q[NumSop];
  req_state_e req_q[NumSop];
  req_kind_e req_kind_q[NumSop];
  step_kind_e [NumSop-1:0] kind_q;
  logic [NumSop-1:0][SetW-1:0] set_q;
  logic [WayW-1:0] step_way_q[NumSop];
  logic [NumSop-1:0][WayW-1:0] way_q;
  logic [NumSop-1:0][NumWays-1:0] ways_q;
  logic [NumWays-1:0] update_ways_q[NumSop];
  logic [NumSop-1:0][TagW-1:0] tag_q;
  logic [ReadsW-1:0] reads_q[NumSop];
  logic [ParkW-1:0] park_q[NumSop];

  // tags and poison bits of the scrub step's set
  logic [NumWays-1:0][TagW-1:0] row_tag_q;
  logic [NumWays-1:0] row_poison_q;
  logic [NumSop-1:0] row_load;

  logic [NumSop-1:0] idle;
  logic [NumSop-1:0] is_scrub;
  logic [NumSop-1:0] keeps;
  logic [NumSop-1:0][NumWays-1:0] watch_q;
  logic [NumSop-1:0] set_held;
  logic [NumSop-1:0] open_take;
  logic [NumSop-1:0] tp_want;
  logic [NumSop-1:0] tp_pick;
  logic [NumSop-1:0] dop_want;
  logic [NumSop-1:0] dop_pick;
  logic [NumSop-1:0] release_want;
  logic [NumSop-1:0] release_pick;
  logic [NumSop-1:0] done_want;
  logic [NumSop-1:0] done_pick;
  logic [NumSop-1:0] finished;
  logic [NumSop-1:0] stream_want;
  logic [NumSop-1:0] tp_wait;
  logic req_empty_q;
  logic tp_load;
  tp_req_t req_next;

  // way queue of the maintenance and retirement streams
  logic queue_alloc;
  logic [SopW-1:0] alloc_slot;
  logic [WayW-1:0] alloc_way;
  logic queue_room;
  logic queue_rsp;
  logic queue_release;
  logic queue_read;
  logic rsp_maint;
  logic [SopW-1:0] queue_rsp_slot;
  logic [WayW-1:0] queue_rsp_way;
  logic head_valid;
  logic [SopW-1:0] head_slot;
  logic [WayW-1:0] head_way;
  logic [TagW-1:0] head_tag;
  logic [PartW-1:0] head_part;
  logic head_poison;
  logic head_release;
  logic head_read;
  logic [NumSop-1:0] queue_busy;
  logic [NumSop-1:0][WayW-1:0] out_way;
  logic [NumSop-1:0][TagW-1:0] out_tag;
  logic [NumSop-1:0][PartW-1:0] out_part;
  logic [NumSop-1:0] out_poison;

  // step input register
  logic in_valid_q;
  sop_step_t in_step_q;
  logic in_ready_q;
  logic step_valid;
  sop_step_t step;
  logic open_free;
  logic in_valid_d;
  logic [NumSop-1:0] active_q;
  logic [NumSop-1:0][SetW-1:0] set_n_q;

  // results for the slots, registered off the tag compare and the event arbiter
  logic [NumSop-1:0] rsp_hit_q;
  tp_rsp_t rsp_q;
  logic [NumSop-1:0] devt_hit_q;
  ecc_status_e devt_status_q;
  logic [WayW-1:0] devt_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_hit_q <= '0;
      rsp_q <= '0;
      devt_hit_q <= '0;
      devt_status_q <= EccClean;
      devt_way_q <= '0;
    end else begin
      for (int s = 0; s < NumSop; s++) begin
        rsp_hit_q[s]  <= tp_rsp_valid_i && (tp_rsp_i.trk == trk_id_t'(SopTrkBase + s));
        devt_hit_q[s] <= devt_valid_i && (devt_i.trk == trk_id_t'(SopTrkBase + s));
      end
      if (tp_rsp_valid_i) begin
        rsp_q <= tp_rsp_i;
      end
      if (devt_valid_i) begin
        devt_status_q <= devt_i.status;
        devt_way_q <= devt_way_i;
      end
    end
  end

  // the row is kept from the scan result of the scrub slot
  always_comb begin
    for (int s = 0; s < NumSop; s++) begin
      row_load[s] = tp_rsp_valid_i && (tp_rsp_i.trk == trk_id_t'(SopTrkBase + s)) && is_scrub[s]
          && (phase_q[s] == SlotScan);
    end
  end

  // open a step in the lowest free slot when no slot holds its set
  always_comb begin
    for (int s = 0; s < NumSop; s++) begin
      idle[s] = phase_q[s] == SlotIdle;
      is_scrub[s] = kind_q[s] == StepScrub;
      keeps[s] = (kind_q[s] == StepMaint) && (maint_cmd_i.op == MaintClean);
      set_held[s] = !idle[s] && (set_q[s] == step.set);
      tp_wait[s] = req_q[s] == ReqWait;
      stream_want[s] = (phase_q[s] == SlotStream) && !is_scrub[s] && (req_q[s] == ReqIdle)
          && (ways_q[s] != '0) && queue_room;
      tp_want[s] = (req_q[s] == ReqWant) || stream_want[s];
      release_want[s] = head_valid && (head_slot == SopW'(s)) && head_release;
      done_want[s] = phase_q[s] == SlotDone;
      if (is_scrub[s]) begin
        dop_want[s] = (phase_q[s] == SlotStream) && (ways_q[s] != '0);
      end else begin
        dop_want[s] = head_valid && (head_slot == SopW'(s)) && head_read && !head_release;
      end
      finished[s] = (phase_q[s] == SlotStream) && (req_q[s] == ReqIdle) && (ways_q[s] == '0)
          && (update_ways_q[s] == '0) && !queue_busy[s] && (reads_q[s] == '0);
      out_way[s] = head_way;
      out_tag[s] = head_tag;
      out_part[s] = head_part;
      out_poison[s] = head_poison;
    end
  end

  // A step that cannot open at once waits in the input register, so the ready toward the step
  // register of dorl_ras is a flop. An empty register lets the step open in its arrival cycle.
  assign step_valid = in_valid_q || (step_valid_i && !in_valid_q);
  assign step = in_valid_q ? in_step_q : step_i;
  assign open_free = (idle != '0) && (set_held == '0);
  assign open_take = (step_valid && open_free) ? first_slot(idle) : '0;
  assign in_valid_d = step_valid && !open_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
      in_ready_q <= 1'b1;
      in_step_q  <= '0;
    end else begin
      in_valid_q <= in_valid_d;
      in_ready_q <= !in_valid_d;
      if (!in_valid_q) begin
        in_step_q <= step_i;
      end
    end
  end

  assign step_ready_o = in_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sop_open_valid_o <= 1'b0;
      sop_open_slot_o  <= '0;
      sop_open_set_o   <= '0;
    end else begin
      sop_open_valid_o <= open_take != '0;
      if (open_take != '0) begin
        sop_open_set_o  <= step.set;
        sop_open_slot_o <= slot_index(open_take);
      end
    end
  end

  // The active flags are decoded from the next phase, so that admission sees a step from the
  // cycle it opens and the port leaves a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
    end else begin
      active_q <= open_take | (active_q & ~done_pick);
    end
  end

  assign sop_active_o = active_q;

  // The sets leave the block from a copy held inverted, so each flop drives only its port and
  // synthesis does not merge it with set_q.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_n_q <= '1;
    end else begin
      for (int s = 0; s < NumSop; s++) begin
        if (open_take[s]) begin
          set_n_q[s] <= ~step.set;
        end
      end
    end
  end

  assign sop_set_o = ~set_n_q;

  // Slot tag requests. The request is registered whole, so that the tag pipeline sees a flop on
  // every bit, and a slot keeps its fields while it waits for the result.
  // A way stream goes ahead of the scans and updates of other slots, because a sweep keeps the
  // other slots scanning empty sets and each scan would otherwise stretch the stream's hold.
  assign tp_load   = req_empty_q || sop_req_ready_i;
  assign tp_pick   = tp_load ? first_slot((stream_want != '0) ? stream_want : tp_want) : '0;

  always_comb begin
    req_next = '0;
    for (int slot = 0; slot < NumSop; slot++) begin
      tp_req_t req;

      req = '0;
      req.trk = trk_id_t'(SopTrkBase + slot);
      req.set = set_q[slot];
      req.way = way_q[slot];
      req.tag = tag_q[slot];
      req.source = is_scrub[slot] ? SrcScrub : SrcMaint;
      req.scope = (kind_q[slot] == StepMaint) ? maint_cmd_i.scope : ScopeSetWay;
      unique case (kind_q[slot])
        StepScrub: req.op = OpRead;
        StepMaint: req.op = line_op_of(maint_cmd_i.op);
        default:   req.op = OpCleanInv;
      endcase
      unique case (req_kind_q[slot])
        ReqScan: req.kind = TpSetScan;
        ReqWay: begin
          req.kind  = TpSetWay;
          req.way   = way_index(first_way(ways_q[slot]));
          req.state = (kind_q[slot] == StepRetire) ? TagRetired : TagInvalid;
        end
        default: begin
          req.kind   = TpUpdate;
          req.poison = 1'b1;
          req.dirty  = 1'b1;
        end
      endcase
      req_next |= {$bits(tp_req_t) {tp_pick[slot]}} & req;
    end
  end

  // the load uses an inverted copy of the valid, so that the port flop drives only the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sop_req_valid_o <= 1'b0;
      req_empty_q <= 1'b1;
      sop_req_o <= '0;
    end else if (tp_load) begin
      sop_req_valid_o <= tp_want != '0;
      req_empty_q <= tp_want == '0;
      sop_req_o <= req_next;
    end
  end

  // A stream op takes its queue entry when it is picked. Slot requests keep their order through
  // both request registers, so each stream result belongs to the oldest entry still waiting.
  assign queue_alloc = tp_load && (stream_want != '0);
  assign alloc_slot  = slot_index(tp_pick);
  assign alloc_way   = way_index(first_way(ways_q[alloc_slot]));
  assign queue_rsp   = (rsp_hit_q & ~tp_wait) != '0;

  always_comb begin
    rsp_maint = 1'b0;
    for (int s = 0; s < NumSop; s++) begin
      rsp_maint |= rsp_hit_q[s] && (kind_q[s] == StepMaint);
    end
  end

  // An invalidate releases the marker of every line it removes, except in a range, whose start
  // released the range. A clean-invalidate or retirement releases only a line it writes back.
  assign queue_read = rsp_q.victim_dirty && !(rsp_maint && maint_cmd_i.op == MaintInv);
  assign queue_release = (rsp_maint && maint_cmd_i.op == MaintInv)
      ? (rsp_q.victim_valid && maint_cmd_i.scope != ScopeRange)
      : (queue_read && !(rsp_maint && maint_cmd_i.op == MaintClean));

  dorl_sop_queue u_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_i(queue_alloc),
      .alloc_slot_i(alloc_slot),
      .alloc_way_i(alloc_way),
      .room_o(queue_room),
      .rsp_valid_i(queue_rsp),
      .rsp_done_i(!(rsp_q.result inside {TpReplay, TpPark})),
      .rsp_release_i(queue_release),
      .rsp_read_i(queue_read),
      .rsp_tag_i(rsp_q.victim_tag),
      .rsp_part_i(rsp_q.victim_part),
      .rsp_poison_i(rsp_q.victim_poison),
      .rsp_slot_o(queue_rsp_slot),
      .rsp_way_o(queue_rsp_way),
      .head_valid_o(head_valid),
      .head_slot_o(head_slot),
      .head_way_o(head_way),
      .head_tag_o(head_tag),
      .head_part_o(head_part),
      .head_poison_o(head_poison),
      .head_release_o(head_release),
      .head_read_o(head_read),
      .release_take_i(release_pick != '0),
      .read_take_i((dop_pick & ~is_scrub) != '0),
      .slot_busy_o(queue_busy)
  );

  dorl_sop_dop u_dop (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i(slice_id_i),
      .row_load_i(row_load != '0),
      .scan_row_i(scan_row_i),
      .row_tag_o(row_tag_q),
      .row_poison_o(row_poison_q),
      .want_i(dop_want),
      .scrub_i(is_scrub),
      .keep_i(keeps),
      .kind_i(kind_q),
      .set_i(set_q),
      .way_i(out_way),
      .ways_i(ways_q),
      .tag_i(out_tag),
      .part_i(out_part),
      .poison_i(out_poison),
      .pick_o(dop_pick),
      .sop_dop_valid_o(sop_dop_valid_o),
      .sop_dop_o(sop_dop_o),
      .sop_dop_ready_i(sop_dop_ready_i)
  );

  dorl_sop_rel u_rel (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .slice_id_i(slice_id_i),
      .maint_start_i(maint_start_i),
      .maint_cmd_i(maint_cmd_i),
      .want_i(release_want),
      .set_i(set_q),
      .tag_i(out_tag),
      .pick_o(release_pick),
      .mrange_valid_o(mrange_valid_o),
      .mrange_first_o(mrange_first_o),
      .mrange_last_o(mrange_last_o)
  );

  // finished steps
  assign done_pick = first_slot(done_want);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_done_valid_o <= 1'b0;
      step_done_o <= '0;
    end else begin
      step_done_valid_o <= done_want != '0;
      for (int s = 0; s < NumSop; s++) begin
        if (done_pick[s]) begin
          step_done_o <= '{kind: kind_q[s], set: set_q[s], way: step_way_q[s]};
        end
      end
    end
  end

  // slot sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSop; s++) begin
        phase_q[s] <= SlotIdle;
        req_q[s] <= ReqIdle;
        req_kind_q[s] <= ReqScan;
        kind_q[s] <= StepScrub;
        set_q[s] <= '0;
        step_way_q[s] <= '0;
        way_q[s] <= '0;
        ways_q[s] <= '0;
        watch_q[s] <= '0;
        update_ways_q[s] <= '0;
        tag_q[s] <= '0;
        reads_q[s] <= '0;
        park_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NumSop; s++) begin
        logic req_done;
        logic [NumWays-1:0] next_way;
        logic [NumWays-1:0] next_update;
        logic [NumWays-1:0] updates;
        logic [NumWays-1:0] returned;
        logic stream_rsp;

        stream_rsp = rsp_hit_q[s] && (req_q[s] != ReqWait);
        returned   = '0;
        if (stream_rsp && (rsp_q.result inside {TpReplay, TpPark})) begin
          returned = NumWays'(1) << queue_rsp_way;
        end

        req_done = rsp_hit_q[s] && (req_q[s] == ReqWait) && !(rsp_q.result inside {TpReplay, TpPark});
        next_way = first_way(ways_q[s]);
        next_update = first_way(update_ways_q[s]);
        updates = update_ways_q[s];

        // tag stream, where every request kind replays and parks alike
        unique case (req_q[s])
          ReqWant: begin
            if (tp_pick[s]) begin
              req_q[s] <= ReqWait;
            end
          end
          ReqWait: begin
            if (rsp_hit_q[s]) begin
              if (rsp_q.result == TpReplay) begin
                req_q[s] <= ReqWant;
              end else if (rsp_q.result == TpPark) begin
                req_q[s]  <= ReqPark;
                park_q[s] <= '1;
              end else begin
                req_q[s] <= ReqIdle;
              end
            end
          end
          ReqPark: begin
            park_q[s] <= park_q[s] - 1'b1;
            if (park_q[s] == '0) begin
              req_q[s] <= is_scrub[s] ? ReqWant : ReqIdle;
            end
          end
          default: ;
        endcase

        // a parked stream op holds back the slot's next ops as well
        if (stream_rsp && rsp_q.result == TpPark) begin
          req_q[s]  <= ReqPark;
          park_q[s] <= '1;
        end

        // read stream
        if (dop_pick[s] && is_scrub[s]) begin
          ways_q[s] <= ways_q[s] & ~next_way;
        end
        reads_q[s] <= reads_q[s] + ReadsW'(dop_pick[s]) - ReadsW'(devt_hit_q[s]);

        // a kept line that a clean reads is watched if it was not poisoned yet
        if (dop_pick[s] && !is_scrub[s]) begin
          watch_q[s][head_way] <= keeps[s] && !head_poison;
        end

        // an uncorrectable word poisons a line that was not poisoned yet
        if (devt_hit_q[s] && (devt_status_q == EccUncorrectable)
            && (is_scrub[s] ? !row_poison_q[devt_way_q] : watch_q[s][devt_way_q])) begin
          updates[devt_way_q] = 1'b1;
        end

        unique case (phase_q[s])
          SlotIdle: begin
            if (open_take[s]) begin
              phase_q[s] <= SlotOpen;
              kind_q[s] <= step.kind;
              set_q[s] <= step.set;
              step_way_q[s] <= step.way;
              way_q[s] <= step.way;
              ways_q[s] <= '0;
              watch_q[s] <= '0;
            end
          end

          SlotOpen: phase_q[s] <= SlotOlder;

          // a retirement acts on its own way without a scan
          SlotOlder: begin
            if (!sop_older_i[s]) begin
              if (kind_q[s] == StepRetire) begin
                phase_q[s] <= SlotStream;
                ways_q[s] <= NumWays'(1) << step_way_q[s];
                req_kind_q[s] <= ReqWay;
              end else begin
                phase_q[s] <= SlotScan;
                req_q[s] <= ReqWant;
                req_kind_q[s] <= ReqScan;
              end
            end
          end

          SlotScan: begin
            if (req_done) begin
              ways_q[s] <= rsp_q.ways;
              phase_q[s] <= (rsp_q.ways == '0) ? SlotDone : SlotStream;
              req_kind_q[s] <= ReqWay;
            end
          end

          SlotStream: begin
            if (finished[s]) begin
              phase_q[s] <= SlotDone;
            end else if (is_scrub[s]) begin
              if (req_q[s] == ReqIdle && update_ways_q[s] != '0) begin
                req_q[s] <= ReqWant;
                req_kind_q[s] <= ReqUpdate;
                way_q[s] <= way_index(next_update);
                tag_q[s] <= row_tag_q[way_index(next_update)];
                updates = updates & ~next_update;
              end
            end else begin
              ways_q[s] <= (ways_q[s] & ~((tp_pick[s] && stream_want[s]) ? next_way : '0))
                  | returned;
              // A poison update waits until no result of the slot's stream is due, because
              // the result of a waiting request is taken as its own.
              if (req_q[s] == ReqIdle && update_ways_q[s] != '0 && ways_q[s] == '0
                  && !queue_busy[s]) begin
                req_q[s] <= ReqWant;
                req_kind_q[s] <= ReqUpdate;
                way_q[s] <= way_index(next_update);
                updates = updates & ~next_update;
              end
            end
          end

          SlotDone: begin
            if (done_pick[s]) begin
              phase_q[s] <= SlotIdle;
            end
          end

          default: phase_q[s] <= SlotIdle;
        endcase

        if (phase_q[s] != SlotIdle) begin
          update_ways_q[s] <= updates;
        end
      end
    end
  end

  logic unused_fields;
  assign unused_fields = ^{
          maint_cmd_i.part,
          maint_cmd_i.slice,
          maint_cmd_i.set,
          maint_cmd_i.way,
          rsp_q.trk,
          rsp_q.way,
          rsp_q.line_dirty,
          rsp_q.line_poison,
          rsp_q.lost,
          maint_cmd_i.first,
          maint_cmd_i.last,
          rsp_q.data_op,
          rsp_q.credit,
          rsp_q.port
      };

  // checks
`ifdef DORL_ASSERT_ON
  logic [NumSop-1:0] scrub_active;

  always_comb begin
    for (int s = 0; s < NumSop; s++) begin
      scrub_active[s] = !idle[s] && is_scrub[s];
    end
  end

  // every opened step is reported done exactly once
  logic [SopW:0] steps_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steps_open_q <= '0;
    end else begin
      steps_open_q <= steps_open_q + (SopW + 1)'(open_take != '0) - (SopW + 1)'(done_pick != '0);
    end
  end

  logic set_shared;

  always_comb begin
    set_shared = 1'b0;
    for (int i = 0; i < NumSop; i++) begin
      for (int j = i + 1; j < NumSop; j++) begin
        if (sop_active_o[i] && sop_active_o[j] && set_q[i] == set_q[j]) begin
          set_shared = 1'b1;
        end
      end
    end
  end

  logic [NumSop-1:0] reads_none;
  logic [NumSop-1:0] reads_full;
  logic [NumSop-1:0] update_early;

  always_comb begin
    for (int s = 0; s < NumSop; s++) begin
      reads_none[s]   = reads_q[s] == '0;
      reads_full[s]   = reads_q[s] == ReadsW'(NumWays + 1);
      update_early[s] = (req_q[s] == ReqWant) && (req_kind_q[s] == ReqUpdate) && queue_busy[s];
    end
  end

  `DORL_ASSERT(one_slot_per_set, !set_shared)
  `DORL_ASSERT(one_scrub_row, $onehot0(scrub_active))
  `DORL_ASSERT(open_one, $onehot0(open_take))
  `DORL_ASSERT(open_into_idle, (open_take & ~idle) == '0)
  `DORL_ASSERT(rsp_expected, queue_rsp |-> rsp_hit_q[queue_rsp_slot] && !is_scrub[queue_rsp_slot])
  `DORL_ASSERT(stream_way, queue_rsp && rsp_q.result == TpDone |-> rsp_q.way == queue_rsp_way)
  `DORL_ASSERT(stream_idle, queue_alloc |-> req_q[alloc_slot] == ReqIdle)
  `DORL_ASSERT(devt_expected, (devt_hit_q & reads_none) == '0)
  `DORL_ASSERT(reads_bounded, (dop_pick & reads_full) == '0)
  `DORL_ASSERT(rsp_one_slot, $onehot0(rsp_hit_q))
  `DORL_ASSERT(devt_one_slot, $onehot0(devt_hit_q))
  `DORL_ASSERT(
      req_slot_waits,
      sop_req_valid_o |-> tp_wait[SopW'(sop_req_o.trk-trk_id_t'(SopTrkBase))] || sop_req_o.kind == TpSetWay)
  `DORL_ASSERT(dop_slot_reads,
               sop_dop_valid_o |-> !reads_none[SopW'(sop_dop_o.trk-trk_id_t'(SopTrkBase))])
  `DORL_ASSERT(req_stable, sop_req_valid_o && !sop_req_ready_i |=> sop_req_valid_o && $stable
                           (sop_req_o))
  `DORL_ASSERT(open_active, sop_open_valid_o |-> sop_active_o[sop_open_slot_o])
  `DORL_ASSERT(step_count, 32'(steps_open_q) == $countones(sop_active_o))
  `DORL_ASSERT(done_quiet, (done_want & ~reads_none) == '0)
  `DORL_ASSERT(active_phase, active_q == ~idle)
  `DORL_ASSERT(in_ready_empty, in_ready_q == !in_valid_q)
  `DORL_ASSERT(req_empty_copy, req_empty_q == !sop_req_valid_o)
  `DORL_ASSERT(set_copy, sop_set_o == set_q)
  `DORL_ASSERT(update_after_stream, (update_early & tp_pick) == '0)
  `DORL_ASSERT(stream_ahead, tp_load && stream_want != '0 |-> (tp_pick & stream_want) != '0)
  `DORL_ASSERT(in_stable, in_valid_q && !open_free |=> in_valid_q && $stable(in_step_q))
  `DORL_ASSERT_KNOWN(req_valid_known, sop_req_valid_o)
  `DORL_ASSERT_KNOWN(done_valid_known, step_done_valid_o)
`endif

endmodule
