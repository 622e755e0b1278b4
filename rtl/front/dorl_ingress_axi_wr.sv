`include "dorl_assert.svh"

module dorl_ingress_axi_wr
  import dorl_pkg::*;
#(
    parameter int unsigned BurstTagW = 4,
    localparam int unsigned BeatW = 9
) (
    input logic clk_i,
    input logic rst_ni,

    input logic wvalid_i,
    output logic wready_o,
    input logic [AxiDataW-1:0] wdata_i,
    input logic [AxiStrbW-1:0] wstrb_i,
    input logic wlast_i,
    input logic wuser_i,

    input logic item_valid_i,
    input logic [BurstTagW-1:0] item_tag_i,
    input line_addr_t item_line_i,
    input logic [LineOffW-1:0] item_off_i,
    input logic [2:0] item_size_i,
    input logic [BeatW-1:0] item_beats_i,
    input logic item_last_i,
    input logic item_refused_i,
    input logic item_held_i,
    input logic item_revisit_i,
    input logic [PartW-1:0] item_part_i,
    input logic [2:0] item_op_i,
    input logic item_stash_i,
    input logic [StashTgtW-1:0] item_stash_tgt_i,
    input logic item_valid_next_i,
    output logic beat_done_o,

    output logic wreq_valid_o,
    output logic wreq_valid_next_o,
    output line_req_t wreq_o,
    output line_req_t wreq_next_o,
    input logic wreq_ready_i,

    output logic form_valid_o,
    output logic [BurstTagW-1:0] form_tag_o,

    output logic wdone_valid_o,
    output logic [BurstTagW-1:0] wdone_tag_o,
    output logic wdone_refused_o,

    input logic init_done_i
);

  localparam int unsigned Slots = 2;

  typedef enum logic [1:0] {
    SlotFree,
    SlotGather,
    SlotHeld,
    SlotFull
  } slot_state_e;

  typedef struct packed {
    line_addr_t line;
    logic [PartW-1:0] part;
    logic [2:0] op;
    logic stash;
    logic [StashTgtW-1:0] stash_tgt;
    logic [BurstTagW-1:0] tag;
  } slot_info_t;

  slot_state_e [Slots-1:0] state_q;
  slot_state_e [Slots-1:0] state_d;
  logic [Slots-1:0][LineBits-1:0] data_q;
  line_mask_t [Slots-1:0] mask_q;
  logic [Slots-1:0] poison_q;
  slot_info_t [Slots-1:0] info_q;
  logic open_q;
  logic open_d;
  logic cur_q;
  logic held_slot_q;
  logic full_head_q;
  logic [1:0] full_count_q;
  logic wready_q;

  logic beat;
  logic gather;
  logic line_end;
  logic fresh;
  logic target;
  logic free_slot;
  logic any_free_d;
  logic complete;
  logic [LineOffW-1:0] unit;
  logic [LineOffW-1:0] lane_end;
  logic [AxiStrbW-1:0] lanes;
  line_mask_t byte_en;
  line_mask_t beat_mask;
  logic beat_poison;
  slot_info_t item_info;

  logic issue;
  logic head;
  logic full_line;
  code_line_t code;
  logic [LineBits-1:0] head_data;
  logic coded_q;
  logic full_line_q;
  logic [WordsPerLine-1:0][CheckBits-1:0] check_q;
  logic enc_busy_q;
  logic enc_start;
  logic [WordBits-1:0] enc_data;
  logic [CodeBits-1:0] enc_code;
  logic unused_bits;
  logic unused_code;

  assign beat = wvalid_i && wready_q;
  assign gather = beat && !item_refused_i;
  assign line_end = (item_beats_i == BeatW'(1));
  assign beat_done_o = beat;

  // slot of this beat
  assign free_slot = (state_q[0] != SlotFree);
  assign fresh = !open_q && !item_revisit_i;
  assign target = item_revisit_i ? held_slot_q : (open_q ? cur_q : free_slot);
  assign complete = gather && line_end && !item_held_i;

  // byte lanes of the beat, from its address up to the end of its size
  assign unit = LineOffW'(1) << item_size_i;
  assign lane_end = (LineOffW'(item_off_i[4:0]) & ~(unit - 1'b1)) + unit;

  always_comb begin
    for (int j = 0; j < AxiStrbW; j++) begin
      lanes[j] = (5'(j) >= item_off_i[4:0]) && (LineOffW'(j) < lane_end);
    end
  end

  assign byte_en = item_off_i[LineOffW-1] ? {lanes, AxiStrbW'(0)} : {AxiStrbW'(0), lanes};
  assign beat_mask = byte_en & {wstrb_i, wstrb_i};

  // a beat that writes no byte carries no poison
  assign beat_poison = wuser_i && (beat_mask != '0);

  assign item_info = '{
          line: item_line_i,
          part: item_part_i,
          op: item_op_i,
          stash: item_stash_i,
          stash_tgt: item_stash_tgt_i,
          tag: item_tag_i
      };

  // slot states
  assign issue = wreq_valid_o && wreq_ready_i;
  assign head = full_head_q;

  always_comb begin
    state_d = state_q;
    if (issue) begin
      state_d[head] = SlotFree;
    end
    if (gather) begin
      if (line_end) begin
        state_d[target] = item_held_i ? SlotHeld : SlotFull;
      end else if (!item_revisit_i) begin
        state_d[target] = SlotGather;
      end
    end
  end

  assign open_d = gather ? !line_end : open_q;

  always_comb begin
    any_free_d = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if (state_d[s] == SlotFree) begin
        any_free_d = 1'b1;
      end
    end
  end

  // Ready is computed a cycle ahead from the next burst and the slot states,
  // because a beat that starts a line needs a free slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wready_q <= 1'b0;
      state_q <= {Slots{SlotFree}};
      mask_q <= '0;
      poison_q <= '0;
      info_q <= '0;
      open_q <= 1'b0;
      cur_q <= 1'b0;
      held_slot_q <= 1'b0;
      full_head_q <= 1'b0;
      full_count_q <= '0;
    end else begin
      wready_q <= init_done_i && item_valid_next_i && (open_d || any_free_d);
      state_q  <= state_d;
      open_q   <= open_d;

      if (gather) begin
        cur_q <= target;
        if (fresh) begin
          mask_q[target]   <= beat_mask;
          poison_q[target] <= beat_poison;
          info_q[target]   <= item_info;
        end else begin
          mask_q[target]   <= mask_q[target] | beat_mask;
          poison_q[target] <= poison_q[target] | beat_poison;
        end
        if (line_end && item_held_i) begin
          held_slot_q <= target;
        end
      end

      // full slots leave in the order they were completed
      if (complete && (full_count_q == '0 || (full_count_q == 2'd1 && issue))) begin
        full_head_q <= target;
      end else if (issue) begin
        full_head_q <= !full_head_q;
      end
      full_count_q <= full_count_q + 2'(complete) - 2'(issue);
    end
  end

  // lanes outside the strobes are written too, they stay outside the mask
  always_ff @(posedge clk_i) begin
    if (gather) begin
      for (int b = 0; b < LineBytes; b++) begin
        if (byte_en[b]) begin
          data_q[target][8*b+:8] <= wdata_i[8*(b%AxiStrbW)+:8];
        end
      end
    end
  end

  // One encoder takes the oldest full slot a word per cycle, through the
  // slot select that the line request already uses.
  assign enc_start = !enc_busy_q && (full_count_q != '0) && !coded_q;
  assign head_data = data_q[head];
  assign enc_data  = enc_busy_q ? head_data[WordBits+:WordBits] : head_data[0+:WordBits];

  dorl_ecc_enc u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coded_q <= 1'b0;
      enc_busy_q <= 1'b0;
    end else begin
      if (enc_start) begin
        enc_busy_q <= 1'b1;
      end else if (enc_busy_q) begin
        enc_busy_q <= 1'b0;
        coded_q <= 1'b1;
      end
      if (issue) begin
        coded_q <= 1'b0;
      end
    end
  end

  // The head mask is final once its slot is full, so the full-line flag is
  // taken while the head is encoded and the request op is decoded from flops.
  always_ff @(posedge clk_i) begin
    if (enc_start) begin
      check_q[0]  <= enc_code[WordBits+:CheckBits];
      full_line_q <= &mask_q[head];
    end
    if (enc_busy_q) begin
      check_q[1] <= enc_code[WordBits+:CheckBits];
    end
  end

  // line request of the oldest full slot
  always_comb begin
    for (int w = 0; w < WordsPerLine; w++) begin
      code[w] = {check_q[w], head_data[w*WordBits+:WordBits]};
    end
  end

  assign full_line = full_line_q;

  always_comb begin
    wreq_o = '0;
    wreq_o.admit = AdmitWait;
    wreq_o.addr = info_q[head].line;
    wreq_o.part = info_q[head].part;
    wreq_o.data = code;
    wreq_o.txn = {1'b1, (TxnW - 1)'(info_q[head].tag)};
    unique case (info_q[head].op)
      AxOpClean: wreq_o.op = OpClean;
      AxOpCleanInv: wreq_o.op = OpCleanInv;
      AxOpInv: wreq_o.op = OpInv;
      default: begin
        wreq_o.op = (info_q[head].stash && full_line) ? OpStash : OpWrite;
        wreq_o.mask = mask_q[head];
        wreq_o.poison = poison_q[head];
        wreq_o.stash_tgt = (info_q[head].stash && full_line) ? info_q[head].stash_tgt : '0;
      end
    endcase
  end

  // The check bits of word 1 are still at the encoder output in the cycle
  // before a freshly coded slot is offered, so the next request takes them
  // from there.
  always_comb begin
    wreq_next_o = wreq_o;
    if (enc_busy_q) begin
      wreq_next_o.data[1] = {enc_code[WordBits+:CheckBits], head_data[WordBits+:WordBits]};
    end
  end

  assign wreq_valid_o = (full_count_q != '0) && coded_q;
  assign wreq_valid_next_o = !issue && (coded_q || enc_busy_q);
  assign wready_o = wready_q;

  // burst progress for the write response
  assign form_valid_o = complete;
  assign form_tag_o = item_tag_i;
  assign wdone_valid_o = beat && item_last_i && line_end;
  assign wdone_tag_o = item_tag_i;
  assign wdone_refused_o = item_refused_i;

  // the beat count comes from AWLEN, so WLAST is not needed
  assign unused_bits = wlast_i ^ item_valid_i;
  assign unused_code = ^enc_code[WordBits-1:0];

  `DORL_ASSERT(beat_has_burst, beat |-> item_valid_i)
  `DORL_ASSERT(fresh_slot_free, gather && fresh |-> state_q[target] == SlotFree)
  `DORL_ASSERT(open_slot_gathering,
               gather && open_q && !item_revisit_i |-> state_q[target] == SlotGather)
  `DORL_ASSERT(revisit_slot_held, gather && item_revisit_i |-> state_q[target] == SlotHeld)
  `DORL_ASSERT(head_is_full, wreq_valid_o |-> state_q[head] == SlotFull)
  `DORL_ASSERT(encode_full_slot, enc_start |-> state_q[head] == SlotFull)
  `DORL_ASSERT(encode_head_held, enc_busy_q |-> state_q[head] == SlotFull && !issue)
  `DORL_ASSERT(full_count_range, full_count_q <= 2'd2)
  `DORL_ASSERT(no_gather_into_issue, !(gather && issue && target == head))
  `DORL_ASSERT(full_line_current, wreq_valid_o |-> full_line_q == &mask_q[head])
  `DORL_ASSERT(wreq_held, wreq_valid_o && !wreq_ready_i |=> wreq_valid_o && $stable(wreq_o))
  `DORL_ASSERT(wreq_valid_next_exact, 1'b1 |=> wreq_valid_o == $past(wreq_valid_next_o))
  `DORL_ASSERT(wreq_next_exact, wreq_valid_next_o |=> wreq_o == $past(wreq_next_o))
  `DORL_ASSERT(wreq_ready_needs_valid, wreq_ready_i |-> wreq_valid_o)
  `DORL_ASSERT(no_ready_before_init, !init_done_i |-> !wready_q)
  `DORL_ASSERT_KNOWN(wvalid_known, wvalid_i)
  `DORL_ASSERT(w_fields_known, wvalid_i |-> !$isunknown({wstrb_i, wuser_i}))

endmodule
