`include "dorl_assert.svh"

module dorl_tagpipe_cmp
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic valid_i,
    input tp_req_t req_i,
    input tag_code_t [NumWays-1:0] row_i,
    input logic [NumWays-1:0][TagEccW-1:0] syndrome_i,
    input logic [NumWays-1:0] hit_valid_i,
    input logic [NumWays-1:0] hit_pending_i,
    input logic [NumWays-1:0][RripW-1:0] rrip_i,
    input logic [NumWays-1:0] scan_ways_i,
    input logic vb_empty_i,

    input logic victim_found_i,
    input logic [NumWays-1:0] victim_onehot_i,
    input logic victim_blocked_i,
    input logic [NumWays-1:0][RripW-1:0] rrip_aged_i,

    output tp_rsp_t rsp_o,
    output logic wr_valid_o,
    output logic [NumWays-1:0] wr_onehot_o,
    output tag_entry_t wr_entry_o,
    output tag_code_t [NumWays-1:0] row_o,
    output logic repair_o,
    output logic [NumWays-1:0] repair_ways_o,
    output logic repair_ue_o,
    output logic [NumWays-1:0] report_onehot_o,
    output logic [TagEccW-1:0] report_syn_o,
    output logic rrip_we_o,
    output logic [NumWays-1:0][RripW-1:0] rrip_o,
    output logic occ_inc_o,
    output logic [PartW-1:0] occ_inc_part_o,
    output logic occ_dec_o,
    output logic [PartW-1:0] occ_dec_part_o,
    output logic [NumWays-1:0] occ_dec_onehot_o,
    output logic vb_take_o
);

  localparam int unsigned InsertLevel = 2;

  // set, scope and the requester are used by the stages around this one
  logic [SetW+$bits(maint_scope_e)+PortW+SrcW+TxnW:0] unused_req;
  assign unused_req = {req_i.set, req_i.scope, req_i.port, req_i.src, req_i.txn, req_i.credit};

  localparam tag_entry_t LostEntry = '{
      tag: '0,
      state: TagLost,
      dirty: 1'b0,
      poison: 1'b0,
      owner: '0
  };

  localparam tag_code_t LostCode = '{
      entry: LostEntry,
      check: TagEccW'(dorl_secded_pkg::check_of(64'(LostEntry), TagEntryW))
  };

  tag_entry_t [NumWays-1:0] entry;
  tag_code_t [NumWays-1:0] fixed;
  logic [NumWays-1:0] err;
  logic [NumWays-1:0] ue;
  logic [NumWays-1:0] lost_way;
  logic [NumWays-1:0] req_onehot;
  logic [NumWays-1:0] sel_onehot;
  logic [NumWays-1:0] ue_err;
  logic [NumWays-1:0] report;

  // lowest set bit, with a log-depth prefix OR in place of a borrow chain
  function automatic logic [NumWays-1:0] first_one(logic [NumWays-1:0] bits);
    logic [NumWays-1:0] below;
    below = bits << 1;
    for (int shift = 1; shift < NumWays; shift = shift * 2) begin
      below |= below << shift;
    end
    return bits & ~below;
  endfunction

  // correct every way from the syndrome found at T2
  for (genvar w = 0; w < NumWays; w++) begin : gen_way
    assign entry[w] = row_i[w].entry;
    assign lost_way[w] = entry[w].state == TagLost;
    assign req_onehot[w] = req_i.way == WayW'(w);

    dorl_secded_fix #(
        .DataWidth(TagEntryW)
    ) u_fix (
        .data_i    (row_i[w].entry),
        .check_i   (row_i[w].check),
        .syndrome_i(syndrome_i[w]),
        .data_o    (fixed[w].entry),
        .check_o   (fixed[w].check),
        .err_o     (err[w]),
        .ue_o      (ue[w])
    );

    assign row_o[w] = !err[w] ? row_i[w] : ue[w] ? LostCode : fixed[w];
  end

  // one event per pass, placed at the first bad way and uncorrectable if any way was
  assign ue_err = ue & err;
  assign report = first_one(err);

  // entry selection
  logic is_lookup;
  logic alloc_op;
  logic hit;
  logic merge;
  logic [NumWays-1:0] hit_onehot;
  tag_entry_t old;
  tag_entry_t victim;
  logic [TagEccW-1:0] report_syn;
  logic [WayW-1:0] hit_way;
  logic [WayW-1:0] victim_way;
  logic old_live;
  logic victim_dirty;
  logic poison_new;
  logic retire;

  assign is_lookup = req_i.kind == TpLookup;
  assign alloc_op = (req_i.op == OpRead) || (req_i.op == OpWrite) || (req_i.op == OpStash);
  assign hit = |hit_valid_i;
  assign merge = |hit_pending_i;
  assign hit_onehot = hit_valid_i | hit_pending_i;
  assign sel_onehot = is_lookup ? hit_onehot : req_onehot;

  always_comb begin
    old = '0;
    victim = '0;
    report_syn = '0;
    hit_way = '0;
    victim_way = '0;
    for (int w = 0; w < NumWays; w++) begin
      old |= sel_onehot[w] ? entry[w] : '0;
      victim |= victim_onehot_i[w] ? entry[w] : '0;
      report_syn |= report[w] ? syndrome_i[w] : '0;
      hit_way |= hit_onehot[w] ? WayW'(w) : '0;
      victim_way |= victim_onehot_i[w] ? WayW'(w) : '0;
    end
  end

  assign old_live = (old.state == TagValid) || (old.state == TagPending);
  assign victim_dirty = (victim.state == TagValid) && victim.dirty;
  assign poison_new = req_i.poison || (old.poison && !req_i.full && req_i.op != OpStash);
  assign retire = req_i.op == OpCleanInv && req_i.state == TagRetired;

  // decision
  tp_rsp_t rsp;
  logic wr;
  logic [NumWays-1:0] wr_onehot;
  tag_entry_t wr_entry;
  logic repair;
  logic rrip_we;
  logic [NumWays-1:0][RripW-1:0] rrip_new;
  logic occ_inc;
  logic occ_dec;
  logic dec_victim;
  logic vb_take;

  always_comb begin
    rsp = '0;
    rsp.trk = req_i.trk;
    rsp.result = TpDone;
    wr = 1'b0;
    wr_onehot = sel_onehot;
    wr_entry = old;
    repair = 1'b0;
    rrip_we = 1'b0;
    rrip_new = rrip_i;
    occ_inc = 1'b0;
    occ_dec = 1'b0;
    dec_victim = 1'b0;
    vb_take = 1'b0;

    if (err != '0) begin
      // write the repaired row and let the op come back
      rsp.result = TpReplay;
      wr = 1'b1;
      wr_onehot = '0;
      repair = 1'b1;
    end else begin
      unique case (req_i.kind)
        TpLookup: begin
          if (hit) begin
            rsp.result = TpHit;
            rsp.way = hit_way;
            rsp.line_dirty = old.dirty;
            rsp.line_poison = old.poison;
            rsp.victim_tag = old.tag;
            rsp.victim_part = old.owner;
            unique case (req_i.op)
              OpWrite, OpStash: begin
                wr = !old.dirty || (old.poison != poison_new);
                wr_entry.dirty = 1'b1;
                wr_entry.poison = poison_new;
              end
              OpClean: begin
                if (old.dirty && vb_empty_i) begin
                  rsp = '0;
                  rsp.trk = req_i.trk;
                  rsp.result = TpPark;
                end else begin
                  wr = old.dirty;
                  wr_entry.dirty = 1'b0;
                  vb_take = old.dirty;
                end
              end
              OpCleanInv, OpInv: begin
                if (req_i.op == OpCleanInv && old.dirty && vb_empty_i) begin
                  rsp = '0;
                  rsp.trk = req_i.trk;
                  rsp.result = TpPark;
                end else begin
                  wr = 1'b1;
                  wr_entry.state = TagInvalid;
                  wr_entry.dirty = 1'b0;
                  wr_entry.poison = 1'b0;
                  occ_dec = 1'b1;
                  vb_take = (req_i.op == OpCleanInv) && old.dirty;
                end
              end
              default: ;
            endcase
            if (alloc_op) begin
              rrip_we = 1'b1;
              for (int w = 0; w < NumWays; w++) begin
                if (hit_onehot[w]) begin
                  rrip_new[w] = '0;
                end
              end
            end
          end else if (merge) begin
            rsp.result = TpMerge;
            rsp.way = hit_way;
            if (alloc_op) begin
              rrip_we = 1'b1;
              for (int w = 0; w < NumWays; w++) begin
                if (hit_onehot[w]) begin
                  rrip_new[w] = '0;
                end
              end
            end
          end else begin
            rsp.lost = lost_way != '0;
            if (!alloc_op) begin
              rsp.result = TpDone;
            end else if (!victim_found_i) begin
              if (req_i.op != OpRead && vb_empty_i) begin
                rsp.result = TpPark;
              end else begin
                rsp.result = TpMissNoAlloc;
                vb_take = req_i.op != OpRead;
              end
            end else if (victim_blocked_i || (victim_dirty && vb_empty_i)) begin
              rsp.result = TpPark;
            end else begin
              rsp.result = TpMissAlloc;
              rsp.way = victim_way;
              rsp.victim_valid = victim.state == TagValid;
              rsp.victim_dirty = victim_dirty;
              rsp.victim_poison = (victim.state == TagValid) && victim.poison;
              rsp.victim_tag = victim.tag;
              rsp.victim_part = victim.owner;
              wr = 1'b1;
              wr_onehot = victim_onehot_i;
              wr_entry = '{
                  tag: req_i.tag,
                  state: TagPending,
                  dirty: 1'b0,
                  poison: 1'b0,
                  owner: req_i.part
              };
              occ_inc = 1'b1;
              occ_dec = victim.state == TagValid;
              dec_victim = 1'b1;
              vb_take = victim_dirty;
              rrip_we = 1'b1;
              for (int w = 0; w < NumWays; w++) begin
                rrip_new[w] = victim_onehot_i[w] ? RripW'(InsertLevel) : rrip_aged_i[w];
              end
            end
          end
        end

        TpFill: begin
          rsp.way = req_i.way;
          if (old.state == TagPending && old.tag == req_i.tag) begin
            wr = 1'b1;
            if (req_i.state == TagValid) begin
              wr_entry.state  = TagValid;
              wr_entry.dirty  = req_i.dirty;
              wr_entry.poison = req_i.poison;
            end else begin
              wr_entry.state = TagInvalid;
              occ_dec = 1'b1;
            end
          end
        end

        // A maintenance step keeps no tags of its lines and names the way alone. Its set is
        // held, so the entry is still the line that its read found.
        TpUpdate: begin
          rsp.way = req_i.way;
          if (old.state == TagValid && (old.tag == req_i.tag || req_i.source == SrcMaint)) begin
            wr = !(old.dirty && old.poison);
            wr_entry.dirty = 1'b1;
            wr_entry.poison = 1'b1;
          end
        end

        TpSetWay: begin
          rsp.way = req_i.way;
          rsp.line_dirty = old.dirty;
          rsp.line_poison = old.poison;
          rsp.victim_valid = old.state == TagValid;
          rsp.victim_dirty = (old.state == TagValid) && old.dirty;
          rsp.victim_poison = (old.state == TagValid) && old.poison;
          rsp.victim_tag = old.tag;
          rsp.victim_part = old.owner;
          unique case (req_i.op)
            OpClean, OpCleanInv, OpInv: begin
              if (req_i.op != OpInv && rsp.victim_dirty && vb_empty_i) begin
                rsp = '0;
                rsp.trk = req_i.trk;
                rsp.result = TpPark;
              end else if (old.state == TagValid) begin
                wr = 1'b1;
                vb_take = req_i.op != OpInv && old.dirty;
                if (req_i.op == OpClean) begin
                  wr_entry.dirty = 1'b0;
                  wr = old.dirty;
                end else begin
                  wr_entry.state = retire ? TagRetired : TagInvalid;
                  wr_entry.dirty = 1'b0;
                  wr_entry.poison = 1'b0;
                  occ_dec = 1'b1;
                end
              end else if (retire && old.state != TagPending) begin
                // a retired location leaves victim choice whatever it held
                wr = 1'b1;
                wr_entry.state = TagRetired;
                wr_entry.dirty = 1'b0;
                wr_entry.poison = 1'b0;
              end else if (req_i.op != OpClean
                           && (old.state == TagRetired || old.state == TagLost)) begin
                wr = 1'b1;
                wr_entry.state = TagInvalid;
                wr_entry.dirty = 1'b0;
                wr_entry.poison = 1'b0;
              end
            end
            OpWrite: begin
              // marks a free way retired (or free again), never a live line
              if (old.state == TagInvalid
                  && (req_i.state == TagInvalid || req_i.state == TagRetired)) begin
                wr = 1'b1;
                wr_entry.state = req_i.state;
                wr_entry.dirty = 1'b0;
                wr_entry.poison = 1'b0;
              end
            end
            default: ;
          endcase
        end

        TpSetScan: begin
          rsp.ways = scan_ways_i;
        end

        default: ;
      endcase
    end
  end

  assign rsp_o = rsp;
  assign wr_valid_o = valid_i && wr;
  assign wr_onehot_o = wr_onehot;
  assign wr_entry_o = wr_entry;
  assign repair_o = valid_i && repair;
  assign repair_ways_o = err;
  assign repair_ue_o = ue_err != '0;
  assign report_onehot_o = report;
  assign report_syn_o = report_syn;
  assign rrip_we_o = valid_i && rrip_we;
  assign rrip_o = rrip_new;
  assign occ_inc_o = valid_i && occ_inc;
  assign occ_inc_part_o = req_i.part;
  assign occ_dec_o = valid_i && occ_dec;
  assign occ_dec_part_o = dec_victim ? victim.owner : old.owner;
  assign occ_dec_onehot_o = dec_victim ? victim_onehot_i : sel_onehot;
  assign vb_take_o = valid_i && vb_take;

  `DORL_ASSERT(hit_unique, valid_i && err == '0 |-> $onehot0(hit_onehot))
  `DORL_ASSERT(lookup_op_known, valid_i && is_lookup |-> req_i.op != OpRelease)
  `DORL_ASSERT(take_needs_credit, vb_take_o |-> !vb_empty_i)
  `DORL_ASSERT(write_onehot, wr_valid_o && !repair_o |-> $onehot(wr_onehot))
  `DORL_ASSERT(dec_needs_live, occ_dec_o && !occ_inc_o |-> old_live)
  `DORL_ASSERT(scan_writes_nothing, valid_i && req_i.kind == TpSetScan |-> !wr_valid_o || repair_o)
  `DORL_ASSERT(scan_keeps_rrip, valid_i && req_i.kind == TpSetScan |-> !rrip_we_o && !occ_dec_o)
  `DORL_ASSERT_KNOWN(valid_known, valid_i)
  `DORL_ASSERT_KNOWN(result_known, valid_i ? rsp.result : TpDone)

endmodule
