`include "dorl_assert.svh"

module dorl_trk_adm
  import dorl_pkg::*;
  import dorl_trk_entry_pkg::adm_flags_t;
  import dorl_trk_entry_pkg::adm_t;
  import dorl_trk_entry_pkg::adm_of;
(
    input logic clk_i,
    input logic rst_ni,

    input logic req_valid_i,
    input line_req_t req_i,
    input adm_flags_t adm_flags_i,

    input logic [NumTrk-1:0] active_i,
    input logic [NumTrk-1:0] free_i,
    input logic [NumTrk-1:0] hold_i,
    input logic [NumTrk-1:0] undecided_i,
    input logic [NumTrk-1:0] vic_live_i,
    input logic [NumTrk-1:0] in_pipe_i,
    input logic [NumTrk-1:0] write_class_i,
    input logic [NumTrk-1:0] busy_i,
    input logic [NumTrk-1:0] fill_owner_i,
    input logic [NumTrk-1:0][WayW-1:0] way_i,

    output line_addr_t [NumTrk-1:0] addr_o,
    output logic [NumTrk-1:0] issue_ok_o,
    output logic [NumTrk-1:0] wake_o,

    input logic tp_rsp_valid_i,
    input tp_rsp_t tp_rsp_i,
    output logic [NumTrk-1:0] merge_load_o,
    output logic [NumTrk-1:0] merge_owner_hits_o,
    output trk_id_t merge_owner_o,

    input logic sop_open_valid_i,
    input logic [SopW-1:0] sop_open_slot_i,
    input logic [SetW-1:0] sop_open_set_i,
    input logic [NumSop-1:0] sop_active_i,
    input logic [NumSop-1:0][SetW-1:0] sop_set_i,
    output logic [NumSop-1:0] sop_older_o
);

  line_addr_t [NumTrk-1:0] addr_q;
  logic adm_write_class;
  // Registers that drive a port alone are held inverted, so the flop output reaches the port
  // without an inverter.
  logic [NumTrk-1:0] issue_ok_n_q;
  logic [NumTrk-1:0] busy_prev_q;

  // set chain: youngest live tracker of each set, and the one each tracker waits behind
  logic [NumTrk-1:0] set_tail_q;
  logic [NumTrk-1:0] set_link_q;
  trk_id_t [NumTrk-1:0] set_pred_q;

  // line chain: youngest write-class tracker of each line, and the one each tracker waits for
  logic [NumTrk-1:0] wr_tail_q;
  logic [NumTrk-1:0] wr_link_q;
  trk_id_t [NumTrk-1:0] wr_pred_q;

  // a read names the first write-class tracker admitted after it on its line
  logic [NumTrk-1:0] rd_succ_q;
  trk_id_t [NumTrk-1:0] rd_succ_id_q;

  // Requests admitted while a set-level step holds their set wait for its slot. A new open of
  // the slot also ends the wait, because the active level may not drop between two steps.
  logic [NumTrk-1:0] sop_wait_q;
  logic [NumTrk-1:0][SopW-1:0] sop_slot_q;
  logic [NumSop-1:0][NumTrk-1:0] sop_older_q;
  logic open_prev_q;
  logic [SopW-1:0] open_prev_slot_q;
  logic [SetW-1:0] open_prev_set_q;

  logic [NumTrk-1:0] line_match;
  logic [NumTrk-1:0] set_match;
  logic [NumTrk-1:0] open_match;
  logic [NumTrk-1:0] live;
  logic [NumTrk-1:0] set_closed;
  logic [NumTrk-1:0] set_hit;
  logic [NumTrk-1:0] wr_hit;
  logic [NumTrk-1:0] rd_join;
  logic [NumTrk-1:0] set_wait;
  logic [NumTrk-1:0] wr_wait;
  logic [NumTrk-1:0] rd_wait;
  logic [NumTrk-1:0] blocked;
  logic [NumSop-1:0] sop_hit;
  logic sop_block;
  logic [SopW-1:0] sop_slot;
  logic [SetW-1:0] adm_set;

  // admission from the registered flags of the retry unit
  adm_t adm;
  logic [NumTrk-1:0] adm_sel;
  logic adm_valid;
  trk_id_t adm_trk;
  line_addr_t adm_addr;
  logic adm_clear;

  assign adm = adm_of(req_valid_i, req_i, adm_flags_i);
  assign adm_sel = adm.sel;
  assign adm_valid = adm.valid;
  assign adm_trk = adm.trk;
  assign adm_addr = req_i.addr;

  assign adm_write_class = (req_i.op != OpRead);

  // line and set compare against every live tracker
  assign live = active_i & ~free_i;
  assign adm_set = set_of(adm_addr);

  always_comb begin
    for (int m = 0; m < NumTrk; m++) begin
      line_match[m] = live[m] && (addr_q[m] == adm_addr);
      set_match[m]  = live[m] && (set_of(addr_q[m]) == adm_set);
      open_match[m] = hold_i[m] && (set_of(addr_q[m]) == sop_open_set_i);
    end
  end

  // A victim read closes its set until the data has reached the victim buffer, because a
  // younger miss of the victim line would otherwise fetch or write memory ahead of it.
  assign set_closed = undecided_i | vic_live_i;

  // A step opened in this cycle is younger than the request admitted with it. The slot of a
  // step opened in the last cycle is checked as well in case its active flag follows a cycle late.
  always_comb begin
    for (int s = 0; s < NumSop; s++) begin
      sop_hit[s] = ((sop_active_i[s] && sop_set_i[s] == adm_set) ||
                    (open_prev_q && open_prev_slot_q == SopW'(s) && open_prev_set_q == adm_set)) &&
          !(sop_open_valid_i && sop_open_slot_i == SopW'(s));
    end
  end

  assign sop_block = |sop_hit;

  always_comb begin
    sop_slot = '0;
    for (int s = 0; s < NumSop; s++) begin
      sop_slot = sop_slot | (sop_hit[s] ? SopW'(s) : '0);
    end
  end

  assign adm_clear = !(|(line_match & hold_i & (adm_write_class ? '1 : write_class_i))) &&
                       !(|(set_match & set_closed)) && !sop_block;

  // chain links taken at admission
  assign set_hit = set_match & set_tail_q;
  assign wr_hit = line_match & wr_tail_q;
  assign rd_join = adm_write_class ? (line_match & ~write_class_i & ~rd_succ_q) : '0;

  trk_id_t set_pred_new;
  trk_id_t wr_pred_new;

  assign set_pred_new = index_of(set_hit);
  assign wr_pred_new  = index_of(wr_hit);

  // An older tracker that has decided never closes its set again, and one that has stopped
  // holding its line never holds it again, so a link is dropped once its tracker clears.
  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      set_wait[n] = set_link_q[n] && set_closed[set_pred_q[n]];
      wr_wait[n]  = wr_link_q[n] && hold_i[wr_pred_q[n]];
    end
  end

  // a write-class tracker also waits for the reads admitted between it and the write before it
  always_comb begin
    rd_wait = '0;
    for (int m = 0; m < NumTrk; m++) begin
      if (rd_succ_q[m] && hold_i[m]) begin
        rd_wait[rd_succ_id_q[m]] = 1'b1;
      end
    end
  end

  assign blocked = set_wait | wr_wait | (rd_wait & write_class_i) | sop_wait_q;

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NumTrk; n++) begin
      if (adm_sel[n]) begin
        addr_q[n] <= adm_addr;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_ok_n_q <= '1;
      busy_prev_q <= '0;
      set_tail_q <= '0;
      set_link_q <= '0;
      set_pred_q <= '0;
      wr_tail_q <= '0;
      wr_link_q <= '0;
      wr_pred_q <= '0;
      rd_succ_q <= '0;
      rd_succ_id_q <= '0;
      sop_wait_q <= '0;
      sop_slot_q <= '0;
    end else begin
      for (int n = 0; n < NumTrk; n++) begin
        if (adm_sel[n]) begin
          issue_ok_n_q[n] <= !adm_clear;
          set_tail_q[n] <= 1'b1;
          set_link_q[n] <= |set_hit;
          set_pred_q[n] <= set_pred_new;
          wr_tail_q[n] <= adm_write_class;
          wr_link_q[n] <= |wr_hit;
          wr_pred_q[n] <= wr_pred_new;
          rd_succ_q[n] <= 1'b0;
          sop_wait_q[n] <= sop_block;
          sop_slot_q[n] <= sop_slot;
        end else begin
          issue_ok_n_q[n] <= blocked[n];
          set_link_q[n] <= set_wait[n];
          wr_link_q[n] <= wr_wait[n];
          sop_wait_q[n] <= sop_wait_q[n] && sop_active_i[sop_slot_q[n]] &&
              !(sop_open_valid_i && sop_open_slot_i == sop_slot_q[n]);
          if (free_i[n] || (adm_valid && set_hit[n])) begin
            set_tail_q[n] <= 1'b0;
          end
          if (free_i[n] || (adm_valid && adm_write_class && wr_hit[n])) begin
            wr_tail_q[n] <= 1'b0;
          end
          if (adm_valid && rd_join[n]) begin
            rd_succ_q[n] <= 1'b1;
            rd_succ_id_q[n] <= adm_trk;
          end
        end
      end
      busy_prev_q <= busy_i;
    end
  end

  assign addr_o = addr_q;
  assign issue_ok_o = ~issue_ok_n_q;

  // A parked miss is woken when a way of its set is released. One release is named by its set,
  // and when several fall in one cycle every parked tracker is woken. The set compare is made in
  // the cycle of the release, so the wake leaves a flop toward the entries.
  logic [NumTrk-1:0] busy_fall;
  logic [NumTrk-1:0] fall_first;
  logic [NumTrk-1:0] fall_below;
  logic [SetW-1:0] fall_set;
  logic fall_many;
  logic [NumTrk-1:0] wake_n_q;

  assign busy_fall = busy_prev_q & ~busy_i;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int k = 0; k < NumTrk; k++) begin
      fall_below[k] = seen;
      seen = seen || busy_fall[k];
    end
    fall_first = busy_fall & ~fall_below;
  end

  assign fall_set  = set_of(addr_q[index_of(fall_first)]);
  assign fall_many = |(busy_fall & ~fall_first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_n_q <= '1;
    end else begin
      for (int n = 0; n < NumTrk; n++) begin
        wake_n_q[n] <= !(|busy_fall && (fall_many || set_of(addr_q[n]) == fall_set));
      end
    end
  end

  assign wake_o = ~wake_n_q;

  // The owner of a merged read is looked up in the cycle after the tag result, from registered
  // ordering state, to keep the result's tracker number off the 48-row select. The owner is the
  // allocating tracker of the same set and way, and the result is registered toward the entries.
  logic merge_q;
  trk_id_t merge_trk_q;
  logic [NumTrk-1:0] owner_hits;
  logic [SetW-1:0] merge_set;
  logic [WayW-1:0] merge_way;
  logic [NumTrk-1:0] merge_load_n_q;
  logic [NumTrk-1:0] merge_hits_n_q;
  trk_id_t merge_owner_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_q <= 1'b0;
      merge_trk_q <= '0;
    end else begin
      merge_q <= tp_rsp_valid_i && (32'(tp_rsp_i.trk) < NumTrk) &&
          (tp_rsp_i.result == TpMerge) && in_pipe_i[tp_rsp_i.trk];
      merge_trk_q <= tp_rsp_i.trk;
    end
  end

  assign merge_set = set_of(addr_q[merge_trk_q]);
  assign merge_way = way_i[merge_trk_q];

  always_comb begin
    for (int m = 0; m < NumTrk; m++) begin
      owner_hits[m] = fill_owner_i[m] && way_i[m] == merge_way && set_of(addr_q[m]) == merge_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_load_n_q  <= '1;
      merge_hits_n_q  <= '1;
      merge_owner_n_q <= '1;
    end else begin
      for (int n = 0; n < NumTrk; n++) begin
        merge_load_n_q[n] <= !(merge_q && (merge_trk_q == trk_id_t'(n)));
      end
      merge_hits_n_q  <= ~owner_hits;
      merge_owner_n_q <= ~index_of(owner_hits);
    end
  end

  assign merge_load_o = ~merge_load_n_q;
  assign merge_owner_hits_o = ~merge_hits_n_q;
  assign merge_owner_o = ~merge_owner_n_q;

  // A set-level step is ordered only after the trackers of its set that still hold their line,
  // and drops each as it lets go. A tracker that has let go has finished every tag and data
  // access, so one whose response waits for a credit does not hold up the step.
  logic [NumTrk-1:0] open_older;

  always_comb begin
    open_older = open_match;
    if (adm_set == sop_open_set_i) begin
      open_older = open_older | adm_sel;
    end
  end

  logic [NumSop-1:0][NumTrk-1:0] sop_older_d;
  logic [NumSop-1:0] sop_older_n_q;

  always_comb begin
    for (int s = 0; s < NumSop; s++) begin
      if (sop_open_valid_i && sop_open_slot_i == SopW'(s)) begin
        sop_older_d[s] = open_older;
      end else begin
        sop_older_d[s] = sop_older_q[s] & hold_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sop_older_q <= '0;
      sop_older_n_q <= '1;
      open_prev_q <= 1'b0;
      open_prev_slot_q <= '0;
      open_prev_set_q <= '0;
    end else begin
      for (int s = 0; s < NumSop; s++) begin
        sop_older_q[s]   <= sop_older_d[s];
        sop_older_n_q[s] <= !(|sop_older_d[s]);
      end
      open_prev_q <= sop_open_valid_i;
      open_prev_slot_q <= sop_open_slot_i;
      open_prev_set_q <= sop_open_set_i;
    end
  end

  assign sop_older_o = ~sop_older_n_q;

  // checks
  `DORL_ASSERT(adm_to_free_tracker, (adm_sel & active_i) == '0)
  `DORL_ASSERT(one_admission, $onehot0(adm_sel) && (|adm_sel) == adm_valid)
  `DORL_ASSERT(set_tail_unique, adm_valid |-> $onehot0(set_hit))
  `DORL_ASSERT(wr_tail_unique, adm_valid |-> $onehot0(wr_hit))
  `DORL_ASSERT(owner_unique, $onehot0(owner_hits))
  `DORL_ASSERT(merge_has_owner, merge_q |-> |owner_hits)
  `DORL_ASSERT(sop_slot_unique, adm_valid |-> $onehot0(sop_hit))
  `DORL_ASSERT(sop_wait_not_in_pipe, (sop_wait_q & in_pipe_i) == '0)

`ifdef DORL_ASSERT_ON
  // The full older-than matrices are kept in simulation only as the reference for the chains.
  logic [NumTrk-1:0][NumTrk-1:0] line_older_q;
  logic [NumTrk-1:0][NumTrk-1:0] set_older_q;
  logic [NumTrk-1:0] ref_line_block;
  logic [NumTrk-1:0] ref_set_block;
  logic [NumTrk-1:0] ref_owner;
  logic [NumTrk-1:0] ref_wake;
  logic pipe_conflict;
  logic older_dead;
  logic link_dead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_older_q <= '0;
      set_older_q <= '0;
      ref_wake <= '0;
    end else begin
      for (int n = 0; n < NumTrk; n++) begin
        if (adm_sel[n]) begin
          line_older_q[n] <= line_match;
          set_older_q[n] <= set_match;
          ref_wake[n] <= 1'b0;
        end else begin
          line_older_q[n] <= line_older_q[n] & ~free_i;
          set_older_q[n] <= set_older_q[n] & ~free_i;
          ref_wake[n] <= |(set_older_q[n] & busy_fall);
        end
      end
    end
  end

  always_comb begin
    pipe_conflict = 1'b0;
    older_dead = 1'b0;
    link_dead = 1'b0;
    for (int n = 0; n < NumTrk; n++) begin
      ref_line_block[n] = |(line_older_q[n] & hold_i & (write_class_i[n] ? '1 : write_class_i));
      ref_set_block[n]  = |(set_older_q[n] & set_closed);
      if (in_pipe_i[n] &&
          |(line_older_q[n] & in_pipe_i & (write_class_i[n] ? '1 : write_class_i))) begin
        pipe_conflict = 1'b1;
      end
      if (active_i[n] && |((line_older_q[n] | set_older_q[n]) & ~active_i)) begin
        older_dead = 1'b1;
      end
      if (active_i[n] && ((set_link_q[n] && !active_i[set_pred_q[n]]) ||
                          (wr_link_q[n] && !active_i[wr_pred_q[n]]))) begin
        link_dead = 1'b1;
      end
    end
    ref_owner = line_older_q[merge_trk_q] & fill_owner_i;
  end

  logic [NumTrk-1:0] chain_line_block;

  assign chain_line_block = wr_wait | (rd_wait & write_class_i);

  `DORL_ASSERT(no_line_conflict_in_pipe, !pipe_conflict)
  `DORL_ASSERT(older_are_live, !older_dead)
  `DORL_ASSERT(links_are_live, !link_dead)
  `DORL_ASSERT(line_chain_matches, (chain_line_block & active_i) == (ref_line_block & active_i))
  `DORL_ASSERT(set_chain_matches, (set_wait & active_i) == (ref_set_block & active_i))
  `DORL_ASSERT(owner_matches, merge_q |-> owner_hits == ref_owner)
  `DORL_ASSERT(wake_covers_older, (ref_wake & ~wake_o) == '0)
  `DORL_ASSERT(free_is_open, (free_i & (hold_i | set_closed)) == '0)

  // A step is checked against a record kept by the live rule, cleared only when a tracker is
  // freed. Every recorded tracker that still holds its line must hold the step back.
  logic [NumSop-1:0][NumTrk-1:0] ref_sop_older_q;
  logic [NumTrk-1:0] hold_prev_q;
  logic [NumTrk-1:0] active_prev_q;
  logic sop_older_lost;
  logic sop_older_extra;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_sop_older_q <= '0;
      hold_prev_q <= '0;
      active_prev_q <= '0;
    end else begin
      for (int s = 0; s < NumSop; s++) begin
        if (sop_open_valid_i && sop_open_slot_i == SopW'(s)) begin
          for (int m = 0; m < NumTrk; m++) begin
            ref_sop_older_q[s][m] <= (live[m] && set_of(addr_q[m]) == sop_open_set_i) ||
                (adm_sel[m] && adm_set == sop_open_set_i);
          end
        end else begin
          ref_sop_older_q[s] <= ref_sop_older_q[s] & ~free_i;
        end
      end
      hold_prev_q <= hold_i;
      active_prev_q <= active_i;
    end
  end

  always_comb begin
    sop_older_lost = 1'b0;
    sop_older_extra = 1'b0;
    for (int s = 0; s < NumSop; s++) begin
      if ((ref_sop_older_q[s] & hold_i & ~sop_older_q[s]) != '0) begin
        sop_older_lost = 1'b1;
      end
      if ((sop_older_q[s] & ~ref_sop_older_q[s]) != '0) begin
        sop_older_extra = 1'b1;
      end
    end
  end

  `DORL_ASSERT(sop_older_keeps_holders, !sop_older_lost)
  `DORL_ASSERT(sop_older_from_open, !sop_older_extra)
  `DORL_ASSERT(line_not_held_again, (hold_i & ~hold_prev_q & active_prev_q) == '0)
  `DORL_ASSERT(let_go_is_decided, (active_i & ~hold_i & set_closed) == '0)
`endif

  logic unused_rsp;
  assign unused_rsp = ^{tp_rsp_i.way, tp_rsp_i.line_dirty, tp_rsp_i.line_poison, tp_rsp_i.lost,
                        tp_rsp_i.victim_valid, tp_rsp_i.victim_dirty, tp_rsp_i.victim_poison,
                        tp_rsp_i.victim_tag, tp_rsp_i.victim_part, tp_rsp_i.ways,
                        tp_rsp_i.data_op, tp_rsp_i.credit, tp_rsp_i.port};

  logic unused_req;
  assign unused_req = ^{req_i.part, req_i.mask, req_i.data, req_i.poison, req_i.stash_tgt,
                        req_i.txn};

endmodule
