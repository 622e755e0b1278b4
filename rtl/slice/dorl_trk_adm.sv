`include "dorl_assert.svh"

module dorl_trk_adm
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic adm_valid_i,
    input trk_id_t adm_trk_i,
    input line_addr_t adm_addr_i,
    input logic adm_write_class_i,
    output logic adm_clear_o,

    input logic [NumTrk-1:0] active_i,
    input logic [NumTrk-1:0] free_i,
    input logic [NumTrk-1:0] hold_i,
    input logic [NumTrk-1:0] undecided_i,
    input logic [NumTrk-1:0] vic_live_i,
    input logic [NumTrk-1:0] in_pipe_i,
    input logic [NumTrk-1:0] write_class_i,
    input logic [NumTrk-1:0] busy_i,
    input logic [NumTrk-1:0] fill_owner_i,

    output line_addr_t [NumTrk-1:0] addr_o,
    output logic [NumTrk-1:0] issue_ok_o,
    output logic [NumTrk-1:0] wake_o,

    input trk_id_t merge_trk_i,
    output trk_id_t merge_owner_o,
    output logic merge_owner_found_o
);

  line_addr_t [NumTrk-1:0] addr_q;
  logic [NumTrk-1:0][NumTrk-1:0] line_older_q;
  logic [NumTrk-1:0][NumTrk-1:0] set_older_q;
  logic [NumTrk-1:0] issue_ok_q;
  logic [NumTrk-1:0] wake_q;
  logic [NumTrk-1:0] busy_prev_q;

  logic [NumTrk-1:0] line_match;
  logic [NumTrk-1:0] set_match;
  logic [NumTrk-1:0] live;
  logic [NumTrk-1:0] busy_fall;
  logic [NumTrk-1:0] owner_hits;
  logic [NumTrk-1:0] blocked;
  logic [NumTrk-1:0] set_closed;

  // line and set compare against every live tracker
  assign live = active_i & ~free_i;

  always_comb begin
    for (int m = 0; m < NumTrk; m++) begin
      line_match[m] = live[m] && (addr_q[m] == adm_addr_i);
      set_match[m]  = live[m] && (set_of(addr_q[m]) == set_of(adm_addr_i));
    end
  end

  // A victim read closes its set until the data has reached the victim buffer, because a
  // younger miss of the victim line would otherwise fetch or write memory ahead of it.
  assign set_closed = undecided_i | vic_live_i;

  assign adm_clear_o = !(|(line_match & hold_i & (adm_write_class_i ? '1 : write_class_i))) &&
                       !(|(set_match & set_closed));

  // a read waits for older writes of its line, anything else for every older op of its line
  always_comb begin
    for (int n = 0; n < NumTrk; n++) begin
      blocked[n] = |(line_older_q[n] & hold_i & (write_class_i[n] ? '1 : write_class_i)) ||
                   |(set_older_q[n] & set_closed);
    end
  end

  assign busy_fall = busy_prev_q & ~busy_i;

  always_ff @(posedge clk_i) begin
    if (adm_valid_i) begin
      addr_q[adm_trk_i] <= adm_addr_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_older_q <= '0;
      set_older_q <= '0;
      issue_ok_q <= '0;
      wake_q <= '0;
      busy_prev_q <= '0;
    end else begin
      for (int n = 0; n < NumTrk; n++) begin
        if (adm_valid_i && adm_trk_i == trk_id_t'(n)) begin
          line_older_q[n] <= line_match;
          set_older_q[n] <= set_match;
          issue_ok_q[n] <= adm_clear_o;
          wake_q[n] <= 1'b0;
        end else begin
          line_older_q[n] <= line_older_q[n] & ~free_i;
          set_older_q[n] <= set_older_q[n] & ~free_i;
          issue_ok_q[n] <= !blocked[n];
          wake_q[n] <= |(set_older_q[n] & busy_fall);
        end
      end
      busy_prev_q <= busy_i;
    end
  end

  assign addr_o = addr_q;
  assign issue_ok_o = issue_ok_q;
  assign wake_o = wake_q;

  // owner of the pending fill that a merged read waits for
  assign owner_hits = line_older_q[merge_trk_i] & fill_owner_i;

  always_comb begin
    merge_owner_o = '0;
    for (int m = NumTrk - 1; m >= 0; m--) begin
      if (owner_hits[m]) begin
        merge_owner_o = trk_id_t'(m);
      end
    end
  end

  assign merge_owner_found_o = |owner_hits;

  // checks
`ifdef DORL_ASSERT_ON
  logic pipe_conflict;

  always_comb begin
    pipe_conflict = 1'b0;
    for (int n = 0; n < NumTrk; n++) begin
      if (in_pipe_i[n] &&
          |(line_older_q[n] & in_pipe_i & (write_class_i[n] ? '1 : write_class_i))) begin
        pipe_conflict = 1'b1;
      end
    end
  end

  logic older_dead;

  always_comb begin
    older_dead = 1'b0;
    for (int n = 0; n < NumTrk; n++) begin
      if (active_i[n] && |((line_older_q[n] | set_older_q[n]) & ~active_i)) begin
        older_dead = 1'b1;
      end
    end
  end

  `DORL_ASSERT(no_line_conflict_in_pipe, !pipe_conflict)
  `DORL_ASSERT(older_are_live, !older_dead)
  `DORL_ASSERT(owner_unique, $onehot0(owner_hits))
`else
  logic unused_in_pipe;
  assign unused_in_pipe = ^in_pipe_i;
`endif
  `DORL_ASSERT(adm_to_free_tracker, adm_valid_i |-> !active_i[adm_trk_i])

endmodule
