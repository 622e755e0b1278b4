`include "dorl_assert.svh"

module dorl_trk_count
  import dorl_pkg::*;
#(
    parameter int unsigned CtrlDepth = 4,
    localparam int unsigned CntW = TrkW + 1,
    localparam int unsigned RoomW = $clog2(CtrlDepth + 1) + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic [TrkW:0] trk_limit_i,

    input logic [NumTrk-1:0] free_i,
    input logic [NumTrk-1:0][PortW-1:0] port_i,

    input logic adm_new_i,
    input logic [NumPorts-1:0] adm_port_i,
    input logic grant_go_i,
    input logic [NumPorts-1:0] grant_push_i,
    input logic rel_rsv_i,
    input logic expire_i,
    input logic [NumPorts-1:0] port_rel_i,
    input logic [NumPorts-1:0] port_due_i,
    input logic [NumPorts-1:0] refuse_push_i,
    input logic [NumPorts-1:0][RoomW-1:0] ctrl_room_i,

    output logic [3:0] free_ge_o,
    output logic [NumPorts-1:0][3:0] port_lt_o,
    output logic [NumPorts-1:0] acc_trk_o,
    output logic [NumPorts-1:0] acc_rsp_o,
    output logic [NumPorts-1:0] acc_trk_out_o,
    output logic [NumPorts-1:0] acc_rsp_out_o,

    output logic [CntW-1:0] free_count_o,
    output logic [NumPorts-1:0][CntW-1:0] port_count_o,
    output logic [CntW-1:0] release_o,
    output logic [NumPorts-1:0][CntW-1:0] port_release_o
);

  logic [CntW-1:0] free_count_q;
  logic [NumPorts-1:0][CntW-1:0] port_count_q;
  logic [3:0] free_ge_q;
  logic [NumPorts-1:0][3:0] port_lt_q;
  logic [NumPorts-1:0] acc_trk_q;
  logic [NumPorts-1:0] acc_rsp_q;

  // free and per-port tracker counts follow the net change of each cycle
  logic [CntW-1:0] release_count;
  logic [NumPorts-1:0][CntW-1:0] port_release_count;

  always_comb begin
    release_count = '0;
    port_release_count = '0;
    for (int k = 0; k < NumTrk; k++) begin
      release_count = release_count + CntW'(free_i[k]);
      for (int p = 0; p < NumPorts; p++) begin
        port_release_count[p] = port_release_count[p] + CntW'(free_i[k] && port_i[k] == PortW'(p));
      end
    end
  end

  // The count registers take the releases and the late events of the previous cycle, which are
  // registered, so no request field reaches them. The count of this cycle (free_count and
  // port_count) is the register plus those changes, formed from flops alone.
  logic [CntW-1:0] free_count;
  logic [NumPorts-1:0][CntW-1:0] port_count;
  logic [CntW-1:0] release_q;
  logic [NumPorts-1:0][CntW-1:0] port_release_q;
  logic [2:0] free_delta;
  logic [NumPorts-1:0][2:0] port_delta;
  logic [2:0] free_delta_q;
  logic [NumPorts-1:0][2:0] port_delta_q;

  function automatic logic [CntW-1:0] step(logic [CntW-1:0] base, logic [2:0] delta);
    logic [CntW-1:0] result;
    unique case (delta)
      3'd0: result = base - CntW'(2);
      3'd1: result = base - CntW'(1);
      3'd3: result = base + CntW'(1);
      3'd4: result = base + CntW'(2);
      default: result = base;
    endcase
    return result;
  endfunction

  // early change moved by a late rise and a late fall
  function automatic logic [2:0] late_step(logic [2:0] early, logic rise, logic fall);
    logic [2:0] result;
    if (rise && !fall) begin
      result = early + 3'd1;
    end else if (fall && !rise) begin
      result = early - 3'd1;
    end else begin
      result = early;
    end
    return result;
  endfunction

  // flag chosen by a late rise and a late fall of the change
  function automatic logic late_pick(logic at_rise, logic at_even, logic at_fall, logic rise,
                                     logic fall);
    logic result;
    if (rise && !fall) begin
      result = at_rise;
    end else if (fall && !rise) begin
      result = at_fall;
    end else begin
      result = at_even;
    end
    return result;
  endfunction

  // The request sets the early part of each change. The grant and the expiry come later, so
  // every result is formed for them staying, rising or falling by one, and they only select.
  logic [2:0] free_early;
  logic [NumPorts-1:0][2:0] port_early;
  logic [NumPorts-1:0] port_expire;

  always_comb begin
    free_count = step(free_count_q + release_q, free_delta_q);
    free_early = 3'd2 + 3'(rel_rsv_i) - 3'(adm_new_i);
    free_delta = late_step(free_early, expire_i, grant_go_i);
    for (int p = 0; p < NumPorts; p++) begin
      port_count[p]  = step(port_count_q[p] - port_release_q[p], port_delta_q[p]);
      port_early[p]  = 3'd2 + 3'(adm_port_i[p]) - 3'(port_rel_i[p]);
      port_expire[p] = expire_i && port_due_i[p];
      port_delta[p]  = late_step(port_early[p], grant_push_i[p], port_expire[p]);
    end
  end

  // The flags compare every candidate sum with its threshold from the count of this cycle, so
  // the late events only pick a result. Releases of this cycle reach the flags a cycle late.
  // Port flags follow the limit one cycle late, like trk_limit_q.
  logic [7:0] free_cmp;
  logic [NumPorts-1:0][7:0] port_cmp;
  logic [3:0] free_ge_d;
  logic [NumPorts-1:0][3:0] port_lt_d;

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      free_cmp[i] = (CntW + 1)'(free_count) + 1'b1 >= (CntW + 1)'(i);
      for (int p = 0; p < NumPorts; p++) begin
        port_cmp[p][i] = (CntW + 2)'(port_count[p]) + (CntW + 2)'(i) <
            (CntW + 2)'(trk_limit_i) + (CntW + 2)'(2);
      end
    end
    for (int k = 0; k < 4; k++) begin
      free_ge_d[k] = late_pick(
        free_cmp[3'(k+3)-free_early],
        free_cmp[3'(k+4)-free_early],
        free_cmp[3'(k+5)-free_early],
        expire_i,
        grant_go_i
      );
      for (int p = 0; p < NumPorts; p++) begin
        port_lt_d[p][k] = late_pick(
          port_cmp[p][3'(k+1)+port_early[p]],
          port_cmp[p][3'(k)+port_early[p]],
          port_cmp[p][3'(k)+port_early[p]-3'd1],
          grant_push_i[p],
          port_expire[p]
        );
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= CntW'(NumTrk);
      port_count_q <= '0;
      release_q <= '0;
      port_release_q <= '0;
      free_delta_q <= 3'd2;
      port_delta_q <= {NumPorts{3'd2}};
      free_ge_q <= '1;
      port_lt_q <= '1;
    end else begin
      free_count_q <= free_count;
      port_count_q <= port_count;
      release_q <= release_count;
      port_release_q <= port_release_count;
      free_delta_q <= free_delta;
      port_delta_q <= port_delta;
      free_ge_q <= free_ge_d;
      port_lt_q <= port_lt_d;
    end
  end

  // The ready vectors count the request in the crossbar register (admitted this cycle), the one
  // the crossbar may pick this cycle and this cycle's grant, so a port at its limit minus one
  // never gets a second waiting request into the slice's only input register.
  logic [NumPorts-1:0] acc_trk_d;
  logic [NumPorts-1:0] acc_rsp_d;
  logic pick_xbar;
  logic pick_trk;
  logic [1:0] free_taken;
  logic [2:0] free_room;
  logic [2:0] free_room_trk;

  assign pick_xbar  = |(acc_trk_q | acc_rsp_q);
  assign pick_trk   = |acc_trk_q;
  assign free_taken = 2'(adm_new_i) + 2'(grant_go_i);

  always_comb begin
    for (int taken = 0; taken < 3; taken++) begin
      free_room[taken] = free_ge_q[2'(pick_xbar)+2'(taken)];
      free_room_trk[taken] = free_ge_q[2'(pick_trk)+2'(taken)];
    end
  end

  logic [NumPorts-1:0][2:0] port_room;
  logic [NumPorts-1:0][2:0] port_room_trk;
  logic [NumPorts-1:0][1:0] port_taken;
  logic [NumPorts-1:0][2:0] queue_room;
  logic [NumPorts-1:0][1:0] queue_taken;
  logic [NumPorts-1:0] trk_if_no_rsp;
  logic [NumPorts-1:0] port_yield;
  logic free_yield;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_taken[p]  = 2'(adm_port_i[p]) + 2'(grant_push_i[p]);
      queue_taken[p] = 2'(refuse_push_i[p]) + 2'(grant_push_i[p]);
      for (int taken = 0; taken < 3; taken++) begin
        port_room[p][taken] = port_lt_q[p][2'(acc_trk_q[p]||acc_rsp_q[p])+2'(taken)];
        port_room_trk[p][taken] = port_lt_q[p][2'(acc_trk_q[p])+2'(taken)];
        queue_room[p][taken] = ctrl_room_i[p] >= RoomW'(acc_rsp_q[p]) + RoomW'(taken) + 1'b1;
      end
      acc_trk_d[p] = init_done_i && free_room[free_taken] && port_room[p][port_taken[p]];
      trk_if_no_rsp[p] = free_room_trk[free_taken] && port_room_trk[p][port_taken[p]];
      port_yield[p] = trk_if_no_rsp[p] && !port_room[p][port_taken[p]];
    end
  end

  // A request that the crossbar may pick with acc_rsp can take a tracker, so it is counted
  // against acc_trk. When that count alone keeps acc_trk low, acc_rsp is withheld for a cycle
  // to avoid starving a port at a limit of 1 or a slice with one free tracker.
  assign free_yield = |trk_if_no_rsp && !free_room[free_taken];

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      acc_rsp_d[p] = init_done_i && queue_room[p][queue_taken[p]] && !port_yield[p] && !free_yield;
    end
  end

  // The ready vectors leave the block from copies held inverted. The flop's QN output then
  // drives the port with no inverter after it, and the copy is not merged with acc_trk_q.
  logic [NumPorts-1:0] acc_trk_n_q;
  logic [NumPorts-1:0] acc_rsp_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_trk_q   <= '0;
      acc_rsp_q   <= '0;
      acc_trk_n_q <= '1;
      acc_rsp_n_q <= '1;
    end else begin
      acc_trk_q   <= acc_trk_d;
      acc_rsp_q   <= acc_rsp_d;
      acc_trk_n_q <= ~acc_trk_d;
      acc_rsp_n_q <= ~acc_rsp_d;
    end
  end

  assign free_ge_o = free_ge_q;
  assign port_lt_o = port_lt_q;
  assign acc_trk_o = acc_trk_q;
  assign acc_rsp_o = acc_rsp_q;
  assign acc_trk_out_o = ~acc_trk_n_q;
  assign acc_rsp_out_o = ~acc_rsp_n_q;
  assign free_count_o = free_count;
  assign port_count_o = port_count;
  assign release_o = release_q;
  assign port_release_o = port_release_q;

endmodule
