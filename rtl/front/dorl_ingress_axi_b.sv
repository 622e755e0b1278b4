`include "dorl_assert.svh"

module dorl_ingress_axi_b
  import dorl_pkg::*;
#(
    parameter  int unsigned Entries   = 16,
    localparam int unsigned BurstTagW = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic alloc_valid_i,
    input logic [SubIdW-1:0] alloc_id_i,
    output logic [BurstTagW-1:0] alloc_tag_o,
    output logic room_o,

    input logic form_valid_i,
    input logic [BurstTagW-1:0] form_tag_i,

    input logic wdone_valid_i,
    input logic [BurstTagW-1:0] wdone_tag_i,
    input logic wdone_refused_i,

    input logic cpl_valid_i,
    input logic [BurstTagW-1:0] cpl_tag_i,
    input rsp_status_e cpl_status_i,

    output logic bvalid_o,
    input logic bready_i,
    output logic [SubIdW-1:0] bid_o,
    output logic [1:0] bresp_o
);

  // at most 64 lines, because a burst stays inside a 4 KiB page
  localparam int unsigned PendW = 7;

  logic [Entries-1:0][PendW-1:0] pend_q;
  logic [Entries-1:0] wdone_q;
  logic [Entries-1:0][1:0] resp_q;

  logic [Entries-1:0] live;
  logic [Entries-1:0] head;
  logic [Entries-1:0][SubIdW-1:0] id;

  logic [Entries-1:0] free;
  logic [Entries-1:0] form_hit;
  logic [Entries-1:0] cpl_hit;
  logic [Entries-1:0] alloc_hot;
  logic [Entries-1:0] retire_hot;
  logic [1:0] cpl_resp;
  logic [Entries-1:0] ready;
  logic load;
  logic [Entries-1:0] pick_hot;
  logic [BurstTagW-1:0] pick_tag;
  logic any_ready;
  logic pick;
  logic bvalid_q;
  logic [SubIdW-1:0] bid_q;
  logic [1:0] bresp_q;
  logic unused_pick;

  // entry of the next AW, and room for one more after this cycle
  assign free = ~live;

  always_comb begin
    alloc_tag_o = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (free[e]) begin
        alloc_tag_o = BurstTagW'(e);
      end
    end
    alloc_hot = '0;
    if (alloc_valid_i) begin
      alloc_hot[alloc_tag_o] = 1'b1;
    end
    retire_hot = '0;
    if (pick) begin
      retire_hot[pick_tag] = 1'b1;
    end
  end

  assign room_o = |((free & ~alloc_hot) | retire_hot);

  dorl_ingress_axi_order #(
      .Entries(Entries)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_i(alloc_valid_i),
      .alloc_idx_i(alloc_tag_o),
      .alloc_id_i(alloc_id_i),
      .retire_valid_i(pick),
      .retire_idx_i(pick_tag),
      .live_o(live),
      .head_o(head),
      .id_o(id)
  );

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      form_hit[e] = form_valid_i && (form_tag_i == BurstTagW'(e));
      cpl_hit[e]  = cpl_valid_i && (cpl_tag_i == BurstTagW'(e));
    end
  end

  // line completions, the worst status wins (OKAY, SLVERR, DECERR in order)
  always_comb begin
    unique case (cpl_status_i)
      StsOk: cpl_resp = AxiOkay;
      StsDecErr: cpl_resp = AxiDecErr;
      default: cpl_resp = AxiSlvErr;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q  <= '0;
      wdone_q <= '0;
      resp_q  <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (form_hit[e] && !cpl_hit[e]) begin
          pend_q[e] <= pend_q[e] + 1'b1;
        end else if (cpl_hit[e] && !form_hit[e]) begin
          pend_q[e] <= pend_q[e] - 1'b1;
        end
      end

      if (cpl_valid_i && (cpl_resp > resp_q[cpl_tag_i])) begin
        resp_q[cpl_tag_i] <= cpl_resp;
      end

      if (wdone_valid_i) begin
        wdone_q[wdone_tag_i] <= 1'b1;
        if (wdone_refused_i) begin
          resp_q[wdone_tag_i] <= AxiSlvErr;
        end
      end

      if (alloc_valid_i) begin
        pend_q[alloc_tag_o]  <= '0;
        wdone_q[alloc_tag_o] <= 1'b0;
        resp_q[alloc_tag_o]  <= AxiOkay;
      end
    end
  end

  // oldest burst of each id whose lines have all completed
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      ready[e] = head[e] && wdone_q[e] && (pend_q[e] == '0);
    end
  end

  assign load = !bvalid_q || bready_i;
  assign pick = load && any_ready;

  dorl_rr_arb #(
      .N(Entries)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(ready),
      .advance_i(load),
      .gnt_o(pick_hot),
      .idx_o(pick_tag),
      .valid_o(any_ready)
  );

  // B register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      bid_q <= '0;
      bresp_q <= AxiOkay;
    end else if (load) begin
      bvalid_q <= pick;
      if (pick) begin
        bid_q   <= id[pick_tag];
        bresp_q <= resp_q[pick_tag];
      end
    end
  end

  assign bvalid_o = bvalid_q;
  assign bid_o = bid_q;
  assign bresp_o = bresp_q;

  assign unused_pick = ^pick_hot;

  `DORL_ASSERT(alloc_has_room, alloc_valid_i |-> free[alloc_tag_o])
  `DORL_ASSERT(form_for_live, form_valid_i |-> live[form_tag_i] && !wdone_q[form_tag_i])
  `DORL_ASSERT(wdone_for_live, wdone_valid_i |-> live[wdone_tag_i] && !wdone_q[wdone_tag_i])
  `DORL_ASSERT(cpl_expected, cpl_valid_i |-> live[cpl_tag_i] && pend_q[cpl_tag_i] != '0)
  `DORL_ASSERT(pend_no_wrap, form_valid_i |-> pend_q[form_tag_i] != '1)
  `DORL_ASSERT(b_held, bvalid_o && !bready_i |=> bvalid_o && $stable({bid_o, bresp_o}))
  `DORL_ASSERT_KNOWN(bready_known, bready_i)
  `DORL_ASSERT_KNOWN(cpl_valid_known, cpl_valid_i)

endmodule
