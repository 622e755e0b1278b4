module dorl_trk_entry_decide
  import dorl_pkg::*;
  import dorl_trk_entry_pkg::*;
(
    input entry_t q,

    input logic tp_take_i,
    input logic wake_i,
    input logic tp_rsp_valid_i,
    input tp_rsp_t tp_rsp_i,

    input logic merge_load_i,
    input trk_id_t merge_owner_i,
    input logic merge_written_i,
    input logic merge_err_i,
    input logic merge_poison_i,
    input logic owner_written_i,
    input logic owner_err_i,
    input logic owner_poison_i,

    output entry_t d_o
);

  logic is_read;
  logic is_write;
  logic is_stash;
  logic is_maint;

  assign is_read = op_is_read(q.op);
  assign is_write = op_is_write(q.op);
  assign is_stash = q.op == OpStash;
  assign is_maint = op_is_maint(q.op);

  always_comb begin
    entry_t d;
    d = q;

    // waiting for the tag pipeline
    if (q.state == StWait && tp_take_i) begin
      d.state = StLookup;
    end
    if (q.state == StPark) begin
      if (wake_i) begin
        d.backoff = '0;
      end else if (q.backoff != '0) begin
        d.backoff = q.backoff - 1'b1;
      end
      if (tp_take_i) begin
        d.state = StLookup;
      end
    end

    // tag decision
    if (q.state == StLookup && tp_rsp_valid_i) begin
      unique case (tp_rsp_i.result)
        TpHit: begin
          d.state = StAccess;
          d.busy = 1'b1;
          d.way = tp_rsp_i.way;
          d.rsp_pend = 1'b1;
          d.route = RouteCtl;
          d.rsp_kind = RspComp;
          d.rsp_status = StsOk;
          d.rsp_poison = 1'b0;
          // the tag pipeline sends the read op itself when the lookup held a credit
          if (is_read) begin
            d.rd_poison = tp_rsp_i.line_poison;
            d.rsp_pend  = 1'b0;
            d.rd_out    = tp_rsp_i.data_op;
            d.rd_pend   = !tp_rsp_i.data_op;
          end else if (is_write) begin
            d.rd_poison = tp_rsp_i.line_poison;
            d.wr_poison = q.poison || (tp_rsp_i.line_poison && !q.full);
            d.wr_pend = 1'b1;
            d.notice_pend = is_stash;
            // a clean whose write-back failed leaves the line cached and unpoisoned but marked,
            // so any full-line write sends a release
            d.mrel_pend = q.full;
          end else begin
            d.vic_pend   = (q.op != OpInv) && tp_rsp_i.line_dirty;
            d.vic_poison = tp_rsp_i.line_poison;
            d.mrel_pend  = op_drops_marker(q.op, tp_rsp_i.line_dirty);
          end
        end

        TpMerge: begin
          d.state = StMerge;
          d.busy = 1'b1;
          d.way = tp_rsp_i.way;
          d.own_valid = 1'b0;
        end

        TpMissAlloc: begin
          d.state = StAccess;
          d.busy = 1'b1;
          d.alloc = 1'b1;
          d.way = tp_rsp_i.way;
          d.lost = tp_rsp_i.lost;
          d.vic_pend = tp_rsp_i.victim_valid && tp_rsp_i.victim_dirty;
          d.vic_poison = tp_rsp_i.victim_poison;
          d.fill_dirty = is_write;
          d.rsp_pend = 1'b1;
          d.route = RouteCtl;
          d.rsp_kind = RspComp;
          d.rsp_status = StsOk;
          d.rsp_poison = 1'b0;
          if (is_write && q.full) begin
            // full line, no fill
            d.wr_pend = 1'b1;
            d.wr_poison = q.poison;
            d.tpf_pend = 1'b1;
            d.fill_state = TagValid;
            d.mrel_pend = 1'b1;
            d.notice_pend = is_stash;
          end else if (is_read && tp_rsp_i.lost) begin
            d.tpf_pend   = 1'b1;
            d.fill_state = TagInvalid;
            d.fill_err   = 1'b1;
            d.rsp_kind   = RspData;
            d.rsp_poison = 1'b1;
          end else if (is_maint) begin
            d.tpf_pend   = 1'b1;
            d.fill_state = TagInvalid;
            d.fill_err   = 1'b1;
            d.mrel_pend  = op_drops_marker(q.op, 1'b0);
          end else begin
            d.mreq_pend = 1'b1;
            d.fill_wait = 1'b1;
            d.rsp_pend  = 1'b0;
          end
        end

        // a maintenance miss comes back as done
        TpMissNoAlloc, TpDone: begin
          d.state = StAccess;
          d.rsp_pend = 1'b1;
          d.route = RouteCtl;
          d.rsp_kind = RspComp;
          d.rsp_status = StsOk;
          d.rsp_poison = 1'b0;
          if (is_read) begin
            if (tp_rsp_i.lost) begin
              d.rsp_kind   = RspData;
              d.rsp_poison = 1'b1;
            end else begin
              d.mreq_pend = 1'b1;
              d.fill_wait = 1'b1;
              d.rsp_pend  = 1'b0;
            end
          end else if (is_write) begin
            d.nreq_pend = 1'b1;
            d.nevt_wait = 1'b1;
            d.drop_pend = is_stash;
            d.wr_poison = q.poison || (tp_rsp_i.lost && !q.full);
          end else begin
            d.mrel_pend = op_drops_marker(q.op, 1'b0);
          end
        end

        TpPark: begin
          d.state   = StPark;
          d.backoff = BackoffW'(BackoffCycles);
        end

        TpReplay: begin
          d.state   = StPark;
          d.backoff = '0;
        end

        default: ;
      endcase
    end

    // merged read waits for the owner of the fill
    if (merge_load_i) begin
      d.owner = merge_owner_i;
      d.own_valid = 1'b1;
      d.own_written = merge_written_i;
      d.own_err = merge_err_i;
      d.own_poison = merge_poison_i;
    end
    if (q.state == StMerge && q.own_valid) begin
      if (owner_err_i) begin
        d.state = StAccess;
        d.rsp_pend = 1'b1;
        d.route = RouteCtl;
        d.rsp_kind = RspData;
        d.rsp_poison = 1'b1;
      end else if (owner_written_i) begin
        d.state = StAccess;
        d.rd_pend = 1'b1;
        d.rd_poison = owner_poison_i;
      end
    end
    d_o = d;
  end

  logic unused_rsp_fields;
  assign unused_rsp_fields = ^{tp_rsp_i.trk, tp_rsp_i.victim_tag, tp_rsp_i.victim_part, tp_rsp_i.ways,
                               tp_rsp_i.credit, tp_rsp_i.port, tp_rsp_i.data_op};

endmodule
