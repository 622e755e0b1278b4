`include "dorl_assert.svh"

module dorl_trk_grant
  import dorl_pkg::*;
#(
    parameter  int unsigned RoomW   = 4,
    localparam int unsigned SrcIdxW = PortW + SrcW
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [SrcIdxW-1:0] req_source_i,
    input logic refuse_retry_i,
    input logic wait_i,
    input logic maybe_refuse_i,

    input logic [2:0] free_ge_i,
    input logic [NumPorts-1:0][3:0] port_lt_i,
    input logic [NumPorts-1:0] acc_trk_i,
    input logic [NumPorts-1:0] acc_rsp_i,
    input logic [NumPorts-1:0][RoomW-1:0] ctrl_room_i,

    output logic pend_any_o,
    output logic grant_o,
    output logic [SrcIdxW-1:0] grant_src_o,
    output logic grant_gen_o,
    output logic [NumPorts-1:0] grant_push_o
);

  localparam int unsigned PendW = 8;

  logic [NumSrc-1:0][PendW-1:0] pend_q;
  logic [NumSrc-1:0] pend_nz;
  logic [NumSrc-1:0] src_granted;

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      pend_nz[s] = (pend_q[s] != '0);
    end
  end

  // Pending grants hold off retried requests only while some pending source could be granted,
  // so a port that returns no response credits does not stall the others. The admitting blocks
  // read the flag from a register, formed from the next state of the counters and the room of
  // this cycle.
  logic pend_any_q;

  assign pend_any_o = pend_any_q;

  // room judged from registered counts and ready vectors
  logic [NumPorts-1:0] port_room_idle;
  logic [NumPorts-1:0] port_room_adm;
  logic [NumPorts-1:0] queue_room_idle;
  logic [NumPorts-1:0] queue_room_refused;
  logic free_room_idle;
  logic free_room_adm;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_room_idle[p] = acc_trk_i[p] ? port_lt_i[p][1] : port_lt_i[p][0];
      port_room_adm[p] = acc_trk_i[p] ? port_lt_i[p][2] : port_lt_i[p][1];
      queue_room_idle[p] = ctrl_room_i[p] >= RoomW'(acc_rsp_i[p]) + 1'b1;
      queue_room_refused[p] = ctrl_room_i[p] >= RoomW'(acc_rsp_i[p]) + RoomW'(2);
    end
  end

  assign free_room_idle = (|acc_trk_i) ? free_ge_i[1] : free_ge_i[0];
  assign free_room_adm  = (|acc_trk_i) ? free_ge_i[2] : free_ge_i[1];

  // grants go round robin to sources whose port is below its limit and has queue room
  logic [NumSrc-1:0] grant_elig;

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      grant_elig[s] = pend_nz[s] && port_room_idle[s/NumSrcPerPort] &&
          queue_room_idle[s/NumSrcPerPort];
    end
  end

  logic [NumSrc-1:0] pick_onehot;
  logic [SrcIdxW-1:0] pick_src;
  logic pick_any;
  logic pick_valid_q;
  logic [SrcIdxW-1:0] pick_src_q;
  logic [PortW-1:0] pick_port;

  // The ready registers of an idle port at a limit of 1 cycle with a period of three, and a
  // pick that always met the failing phase would never become a grant. A pick that fails on
  // registered state alone is therefore kept for up to two more cycles.
  logic [1:0] pick_tries_q;
  logic pick_keep;
  logic pick_load;
  logic pick_room;

  assign pick_port = pick_src_q[SrcIdxW-1-:PortW];
  assign pick_room = port_room_idle[pick_port] && queue_room_idle[pick_port] && free_room_idle;
  assign pick_keep = pick_valid_q && pend_nz[pick_src_q] && !pick_room && (pick_tries_q != 2'd2);
  assign pick_load = !pick_keep;

  dorl_rr_arb #(
      .N(NumSrc)
  ) u_grant_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(grant_elig),
      .advance_i(pick_load),
      .gnt_o(pick_onehot),
      .idx_o(pick_src),
      .valid_o(pick_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_src_q   <= '0;
      pick_tries_q <= '0;
    end else if (pick_load) begin
      pick_valid_q <= pick_any;
      pick_src_q   <= pick_src;
      pick_tries_q <= '0;
    end else begin
      pick_tries_q <= pick_tries_q + 1'b1;
    end
  end

  logic unused_pick;
  assign unused_pick = ^pick_onehot;

  // A source with a pending grant has every retried request refused, so the request of this
  // cycle can take a tracker only as AdmitWait. A resend at the picked port is counted as
  // refused, which may drop a grant that would have fitted, to keep the reservation compare out
  // of the decision.
  logic grant_any;
  logic room_idle_here;
  logic room_adm_here;
  logic queue_idle_here;
  logic queue_refused_here;
  logic request_here;

  // The flag judges room a cycle late, so a grant goes only while it is set. A retried request
  // is then never admitted in the cycle of a grant.
  assign grant_any = pick_valid_q && pend_nz[pick_src_q] && pend_any_q;
  assign room_idle_here = port_room_idle[pick_port] && free_room_idle;
  assign room_adm_here = port_room_adm[pick_port] && free_room_adm;
  assign queue_idle_here = queue_room_idle[pick_port];
  assign queue_refused_here = queue_room_refused[pick_port];
  assign request_here = (req_source_i[SrcIdxW-1-:PortW] == pick_port);

  always_comb begin
    grant_o = grant_any;
    if (wait_i && request_here) begin
      grant_o = grant_o && room_adm_here && queue_idle_here;
    end else if (wait_i) begin
      grant_o = grant_o && port_room_idle[pick_port] && free_room_adm && queue_idle_here;
    end else if (maybe_refuse_i && request_here) begin
      grant_o = grant_o && room_idle_here && queue_refused_here;
    end else begin
      grant_o = grant_o && room_idle_here && queue_idle_here;
    end
  end

  assign grant_src_o = pick_src_q;

  // The generation of each source flips a cycle after its grant, to keep the decision off the
  // 32 flops, so a grant to the source of the previous cycle's grant takes the flipped bit.
  logic [NumSrc-1:0] gen_q;
  logic granted_q;
  logic [SrcIdxW-1:0] granted_src_q;

  assign grant_gen_o = gen_q[pick_src_q] ^ (granted_q && granted_src_q == pick_src_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_q <= '0;
      granted_q <= 1'b0;
      granted_src_q <= '0;
    end else begin
      granted_q <= grant_o;
      granted_src_q <= pick_src_q;
      if (granted_q) begin
        gen_q[granted_src_q] <= !gen_q[granted_src_q];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      grant_push_o[p] = grant_o && (pick_port == PortW'(p));
    end
    for (int s = 0; s < NumSrc; s++) begin
      src_granted[s] = grant_o && (pick_src_q == SrcIdxW'(s));
    end
  end

  // pending grant counters
  logic [NumSrc-1:0] src_refused;
  logic [NumSrc-1:0] pend_nz_next;
  logic [NumSrc-1:0] src_open;

  always_comb begin
    for (int s = 0; s < NumSrc; s++) begin
      src_refused[s] = refuse_retry_i && req_source_i == SrcIdxW'(s);
      pend_nz_next[s] = (src_refused[s] && !src_granted[s]) ||
          (pend_nz[s] && !(src_granted[s] && !src_refused[s] && pend_q[s] == PendW'(1)));
    end
  end

  // sources that could be granted
  logic [NumPorts-1:0] port_open;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      port_open[p] = port_lt_i[p][0] && (ctrl_room_i[p] != '0);
    end
    for (int s = 0; s < NumSrc; s++) begin
      src_open[s] = pend_nz_next[s] && port_open[s/NumSrcPerPort];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_any_q <= 1'b0;
    end else begin
      pend_any_q <= |src_open;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q <= '0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        if (refuse_retry_i && req_source_i == SrcIdxW'(s) && !src_granted[s]) begin
          if (pend_q[s] != '1) begin
            pend_q[s] <= pend_q[s] + 1'b1;
          end
        end else if (src_granted[s] && !(refuse_retry_i && req_source_i == SrcIdxW'(s))) begin
          pend_q[s] <= pend_q[s] - 1'b1;
        end
      end
    end
  end

  // checks
  `DORL_ASSERT(grant_has_pending, grant_o |-> pend_any_o)
  `DORL_ASSERT(pend_flag_has_source, pend_any_q |-> |pend_nz)

endmodule
