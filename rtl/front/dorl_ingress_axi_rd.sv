`include "dorl_assert.svh"

module dorl_ingress_axi_rd
  import dorl_pkg::*;
#(
    localparam int unsigned BeatW = 9,
    localparam int unsigned SlotW = $clog2(RobLines)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic item_valid_i,
    input logic item_valid_next_i,
    input logic item_refused_next_i,
    input logic item_revisit_next_i,
    input line_addr_t item_line_next_i,
    input logic [PartW-1:0] item_part_next_i,
    input logic [SubIdW-1:0] item_id_i,
    input line_addr_t item_line_i,
    input logic [LineOffW-1:0] item_off_i,
    input logic [2:0] item_size_i,
    input logic [LineOffW-1:0] item_wrap_i,
    input logic [BeatW-1:0] item_beats_i,
    input logic item_last_i,
    input logic item_refused_i,
    input logic item_held_i,
    input logic item_revisit_i,
    input logic [PartW-1:0] item_part_i,
    output logic item_done_o,

    output logic rreq_valid_o,
    output logic rreq_valid_next_o,
    output line_req_t rreq_o,
    output line_req_t rreq_next_o,
    input logic rreq_ready_i,

    input logic rsp_valid_i,
    input logic [SlotW-1:0] rsp_slot_i,
    input code_line_t rsp_data_i,
    input logic rsp_bad_i,

    output logic rvalid_o,
    input logic rready_i,
    output logic [SubIdW-1:0] rid_o,
    output logic [AxiDataW-1:0] rdata_o,
    output logic [1:0] rresp_o,
    output logic rlast_o,
    output logic ruser_o
);

  typedef struct packed {
    logic [SubIdW-1:0] id;
    logic [LineOffW-1:0] off;
    logic [2:0] size;
    logic [LineOffW-1:0] wrap;
    logic [BeatW-1:0] beats;
    logic last;
    logic refused;
    logic revisit;
    logic [SlotW-1:0] row;
  } desc_t;

  logic next_valid_q;
  logic next_valid_d;
  logic [SlotW-1:0] next_slot_q;
  logic [SlotW-1:0] next_slot_d;
  logic [SlotW-1:0] held_slot_q;
  logic [RobLines-1:0] held_q;
  logic [RobLines-1:0] filled_q;
  logic [RobLines-1:0] poison_q;
  logic [RobLines-1:0] refused_q;
  logic [RobLines-1:0] revisit_q;

  logic [RobLines-1:0] live;
  logic [RobLines-1:0] head;
  logic [RobLines-1:0][SubIdW-1:0] order_id;

  logic needs_read;
  logic alloc;
  desc_t alloc_desc;
  logic alloc_q;
  logic [SlotW-1:0] alloc_slot_q;
  desc_t alloc_desc_q;
  logic [RobLines-1:0] reserved;
  logic [RobLines-1:0] spare;
  logic [SlotW-1:0] spare_slot;

  logic direct;
  logic direct_q;
  logic [SlotW-1:0] direct_slot_q;

  logic [RobLines-1:0] ready;
  logic pick_en;
  logic [RobLines-1:0] pick_hot;
  logic [SlotW-1:0] pick_slot;
  logic any_ready;
  logic pick;
  logic pick_valid_q;
  logic [SlotW-1:0] pick_slot_q;
  logic [RobLines-1:0] pick_hot_q;
  logic advance;
  desc_t pick_desc;
  desc_t direct_desc;
  logic retire;
  logic [SlotW-1:0] retire_slot;

  logic out_valid_q;
  desc_t out_desc_q;
  logic out_poison_q;
  code_line_t ram_rdata;

  logic r_valid_q;
  logic r_direct_q;
  logic r_fresh_q;
  logic [LineBits-1:0] r_data_q;
  logic [SubIdW-1:0] r_id_q;
  logic [LineOffW-1:0] r_off_q;
  logic [2:0] r_size_q;
  logic [LineOffW-1:0] r_wrap_q;
  logic [BeatW-1:0] r_count_q;
  logic r_item_last_q;
  logic [1:0] r_resp_q;
  logic r_poison_q;

  logic [LineOffW-1:0] r_off;
  logic [2:0] r_size;
  logic [LineOffW-1:0] r_wrap;
  logic [BeatW-1:0] r_count;
  logic r_item_last;
  logic r_final;
  logic r_free;
  logic r_beat;
  logic load_out;
  logic load;
  logic r_idle;
  logic take_rsp;
  code_line_t check_in;
  logic [LineBits-1:0] check_data;
  logic check_bad;
  logic check_parity;
  logic load_refused;
  logic load_poison;
  logic [LineOffW-1:0] r_unit;
  logic [LineOffW-1:0] r_off_step;
  logic unused_bits;

  // slot for the next item
  assign needs_read = !item_refused_i && !item_revisit_i;
  assign rreq_valid_o = item_valid_i && next_valid_q && needs_read;
  assign alloc = item_valid_i && next_valid_q && (!needs_read || rreq_ready_i);
  assign item_done_o = alloc;
  assign next_valid_d = (!next_valid_q || alloc) ? |spare : next_valid_q;
  assign next_slot_d = (!next_valid_q || alloc) ? spare_slot : next_slot_q;
  assign rreq_valid_next_o = item_valid_next_i && next_valid_d && !item_refused_next_i &&
                             !item_revisit_next_i;

  always_comb begin
    rreq_o = '0;
    rreq_o.op = OpRead;
    rreq_o.admit = AdmitWait;
    rreq_o.addr = item_line_i;
    rreq_o.part = item_part_i;
    rreq_o.txn = TxnW'(next_slot_q);
  end

  // the request of the next cycle, for the port's request register
  always_comb begin
    rreq_next_o = '0;
    rreq_next_o.op = OpRead;
    rreq_next_o.admit = AdmitWait;
    rreq_next_o.addr = item_line_next_i;
    rreq_next_o.part = item_part_next_i;
    rreq_next_o.txn = TxnW'(next_slot_d);
  end

  always_comb begin
    alloc_desc.id = item_id_i;
    alloc_desc.off = item_off_i;
    alloc_desc.size = item_size_i;
    alloc_desc.wrap = item_wrap_i;
    alloc_desc.beats = item_beats_i;
    alloc_desc.last = item_last_i;
    alloc_desc.refused = item_refused_i;
    alloc_desc.revisit = item_revisit_i;
    alloc_desc.row = item_revisit_i ? held_slot_q : next_slot_q;
  end

  // The next slot is picked a cycle ahead and then held, so the txn of a
  // waiting request never changes. The slot in use and the one still being
  // entered into the order are left out, so the pick needs no take.
  always_comb begin
    reserved = '0;
    if (next_valid_q) begin
      reserved[next_slot_q] = 1'b1;
    end
    if (alloc_q) begin
      reserved[alloc_slot_q] = 1'b1;
    end
    spare = ~(live | held_q | reserved);
    spare_slot = '0;
    for (int s = RobLines - 1; s >= 0; s--) begin
      if (spare[s]) begin
        spare_slot = SlotW'(s);
      end
    end
  end

  // A taken line enters the id order and the descriptor copies a cycle
  // later, from registers, so the crossbar ready meets only enables. Its
  // response cannot arrive that soon.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q <= 1'b0;
      alloc_slot_q <= '0;
      alloc_desc_q <= '0;
    end else begin
      alloc_q <= alloc;
      if (alloc) begin
        alloc_slot_q <= next_slot_q;
        alloc_desc_q <= alloc_desc;
      end
    end
  end

  dorl_ingress_axi_order #(
      .Entries(RobLines)
  ) u_order (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_valid_i(alloc_q),
      .alloc_idx_i(alloc_slot_q),
      .alloc_id_i(alloc_desc_q.id),
      .retire_valid_i(retire),
      .retire_idx_i(retire_slot),
      .live_o(live),
      .head_o(head),
      .id_o(order_id)
  );

  // Descriptors sit in two copies, one read by the pick and one by the
  // direct path, so neither needs a multiplexer over the slots.
  dorl_ram_1r1w #(
      .Depth(RobLines),
      .Width($bits(desc_t)),
      .Kind (10)
  ) u_pick_desc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(alloc_q),
      .waddr_i(alloc_slot_q),
      .wdata_i(alloc_desc_q),
      .re_i(pick),
      .raddr_i(pick_slot),
      .rdata_o(pick_desc)
  );

  dorl_ram_1r1w #(
      .Depth(RobLines),
      .Width($bits(desc_t)),
      .Kind (10)
  ) u_direct_desc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(alloc_q),
      .waddr_i(alloc_slot_q),
      .wdata_i(alloc_desc_q),
      .re_i(take_rsp),
      .raddr_i(rsp_slot_i),
      .rdata_o(direct_desc)
  );

  // A response that is the oldest line of its id goes straight to R when
  // nothing else is on its way there.
  assign direct = take_rsp && head[rsp_slot_i];

  // The direct line is retired from the id order a cycle late, from
  // registers, to keep the slot lookup off the order update. Until then it
  // is kept out of the pick, and the buffer output waits a cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      direct_q <= 1'b0;
      direct_slot_q <= '0;
    end else begin
      direct_q <= direct;
      direct_slot_q <= rsp_slot_i;
    end
  end

  // oldest line of each id that can be sent, less the one already picked
  always_comb begin
    for (int s = 0; s < RobLines; s++) begin
      ready[s] = head[s] && (filled_q[s] || refused_q[s] || revisit_q[s]) && !pick_hot_q[s] &&
                 !(direct_q && (direct_slot_q == SlotW'(s)));
    end
  end

  // The pick is registered and the line is read and retired in the next
  // cycle, which keeps the arbiter apart from the order update.
  assign advance = pick_valid_q && (!out_valid_q || load_out) && !direct_q;
  assign pick_en = !pick_valid_q || advance;

  dorl_rr_arb #(
      .N(RobLines)
  ) u_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .req_i(ready),
      .advance_i(pick_en),
      .gnt_o(pick_hot),
      .idx_o(pick_slot),
      .valid_o(any_ready)
  );

  assign pick = pick_en && any_ready;
  assign retire = direct_q || advance;
  assign retire_slot = direct_q ? direct_slot_q : pick_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_slot_q  <= '0;
      pick_hot_q   <= '0;
    end else if (pick_en) begin
      pick_valid_q <= any_ready;
      pick_slot_q  <= pick_slot;
      pick_hot_q   <= any_ready ? pick_hot : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_valid_q <= 1'b0;
      next_slot_q <= '0;
      held_slot_q <= '0;
      held_q <= '0;
      filled_q <= '0;
      poison_q <= '0;
      refused_q <= '0;
      revisit_q <= '0;
    end else begin
      next_valid_q <= next_valid_d;
      next_slot_q  <= next_slot_d;

      if (alloc) begin
        filled_q[next_slot_q]  <= 1'b0;
        poison_q[next_slot_q]  <= 1'b0;
        refused_q[next_slot_q] <= item_refused_i;
        revisit_q[next_slot_q] <= item_revisit_i;
        if (item_held_i) begin
          held_q[next_slot_q] <= 1'b1;
          held_slot_q <= next_slot_q;
        end
      end

      if (rsp_valid_i) begin
        filled_q[rsp_slot_i] <= 1'b1;
        poison_q[rsp_slot_i] <= rsp_bad_i;
      end

      // a revisit reads the row of its first visit, which is then released
      if (advance && pick_desc.revisit) begin
        held_q[pick_desc.row] <= 1'b0;
      end
    end
  end

  // Every response is written, a direct one too, so the write enable does
  // not wait for the slot lookup.
  dorl_ram_1r1w #(
      .Depth(RobLines),
      .Width($bits(code_line_t)),
      .Kind (8)
  ) u_ram (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .we_i(rsp_valid_i),
      .waddr_i(rsp_slot_i),
      .wdata_i(rsp_data_i),
      .re_i(advance && !pick_desc.refused),
      .raddr_i(pick_desc.row),
      .rdata_o(ram_rdata)
  );

  // buffer output stage, the RAM output holds the line until R takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_desc_q   <= '0;
      out_poison_q <= 1'b0;
    end else begin
      if (advance) begin
        out_valid_q  <= 1'b1;
        out_desc_q   <= pick_desc;
        out_poison_q <= poison_q[pick_desc.row] && !pick_desc.refused;
      end else if (load_out) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  // R register, loaded from the buffer or straight from the response
  assign load_out = out_valid_q && r_free;
  assign load = take_rsp || load_out;

  // The check input and the R fields follow the response port whenever R
  // could take a response, which keeps the slot lookup and the response
  // valid off them. Only the valid flag waits for the lookup. Nothing else
  // loads R in those cycles.
  assign r_idle = !r_valid_q && !out_valid_q && !pick_valid_q;
  assign take_rsp = rsp_valid_i && r_idle;
  assign check_in = r_idle ? rsp_data_i : ram_rdata;

  dorl_egress_chk u_chk (
      .code_i  (check_in),
      .data_o  (check_data),
      .bad_o   (check_bad),
      .parity_o(check_parity)
  );

  assign load_refused = !r_idle && out_desc_q.refused;
  assign load_poison = !load_refused && ((r_idle ? rsp_bad_i : out_poison_q) || check_bad);

  // A direct line takes its beat fields from the direct descriptor copy,
  // which arrives a cycle after the data and holds until the line is sent.
  assign r_off = r_fresh_q ? direct_desc.off : r_off_q;
  assign r_count = r_fresh_q ? direct_desc.beats : r_count_q;
  assign r_size = r_direct_q ? direct_desc.size : r_size_q;
  assign r_wrap = r_direct_q ? direct_desc.wrap : r_wrap_q;
  assign r_item_last = r_direct_q ? direct_desc.last : r_item_last_q;
  assign r_final = (r_count == BeatW'(1));

  assign r_free = !r_valid_q || (rready_i && r_final);
  assign r_beat = r_valid_q && rready_i;
  assign r_unit = LineOffW'(1) << r_size;
  assign r_off_step = (r_off & ~r_wrap) | (((r_off & ~(r_unit - 1'b1)) + r_unit) & r_wrap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_direct_q <= 1'b0;
      r_fresh_q <= 1'b0;
      r_id_q <= '0;
      r_off_q <= '0;
      r_size_q <= '0;
      r_wrap_q <= '0;
      r_count_q <= '0;
      r_item_last_q <= 1'b0;
      r_resp_q <= AxiOkay;
      r_poison_q <= 1'b0;
    end else begin
      if (load) begin
        r_valid_q <= load_out || direct;
        r_direct_q <= direct;
        r_fresh_q <= direct;
        r_id_q <= out_desc_q.id;
        r_off_q <= out_desc_q.off;
        r_size_q <= out_desc_q.size;
        r_wrap_q <= out_desc_q.wrap;
        r_count_q <= out_desc_q.beats;
        r_item_last_q <= out_desc_q.last;
        r_resp_q <= (load_poison || load_refused) ? AxiSlvErr : AxiOkay;
        r_poison_q <= load_poison;
      end else if (r_beat) begin
        r_valid_q <= !r_final;
        r_fresh_q <= 1'b0;
        r_off_q   <= r_off_step;
        r_count_q <= r_count - 1'b1;
      end
    end
  end

  // refused bursts return zero data
  always_ff @(posedge clk_i) begin
    if (load) begin
      r_data_q <= load_refused ? '0 : check_data;
    end
  end

  assign rvalid_o = r_valid_q;
  assign rid_o = r_direct_q ? direct_desc.id : r_id_q;
  assign rdata_o = r_off[LineOffW-1] ? r_data_q[LineBits-1:AxiDataW] : r_data_q[AxiDataW-1:0];
  assign rresp_o = r_resp_q;
  assign rlast_o = r_item_last && r_final;
  assign ruser_o = r_poison_q;

  assign unused_bits = ^{order_id, out_desc_q.revisit, out_desc_q.row,
                         direct_desc.refused, direct_desc.revisit, direct_desc.row, check_parity};

  `DORL_ASSERT(rsp_expected, rsp_valid_i |-> live[rsp_slot_i] && !filled_q[rsp_slot_i])
  `DORL_ASSERT(rsp_for_read, rsp_valid_i |-> !refused_q[rsp_slot_i] && !revisit_q[rsp_slot_i])
  `DORL_ASSERT(next_slot_spare, next_valid_q |-> !live[next_slot_q] && !held_q[next_slot_q])
  `DORL_ASSERT(revisit_row_held, item_valid_i && item_revisit_i |-> held_q[held_slot_q])
  `DORL_ASSERT(take_excludes_buffer, take_rsp |-> !load_out)
  `DORL_ASSERT(direct_when_idle, direct |-> !r_valid_q && !out_valid_q && !advance)
  `DORL_ASSERT(picked_stays_head, pick_valid_q |-> live[pick_slot_q] && head[pick_slot_q])
  `DORL_ASSERT(picked_once, pick_valid_q && !advance |=> pick_valid_q && $stable(pick_slot_q))
  `DORL_ASSERT(
      pick_desc_matches,
      advance |-> pick_desc.refused == refused_q[pick_slot_q] && pick_desc.revisit == revisit_q[pick_slot_q])
  `DORL_ASSERT(held_row_not_reused, alloc |-> !held_q[next_slot_q])
  `DORL_ASSERT(next_slot_not_entering, next_valid_q && alloc_q |-> next_slot_q != alloc_slot_q)
  `DORL_ASSERT(one_retire, !(direct_q && advance))
  `DORL_ASSERT(direct_retire_head, direct_q |-> head[direct_slot_q])
  `DORL_ASSERT(direct_desc_read,
               r_valid_q && r_direct_q |-> !direct_desc.refused && !direct_desc.revisit)
  `DORL_ASSERT(rreq_held, rreq_valid_o && !rreq_ready_i |=> rreq_valid_o && $stable(rreq_o))
  `DORL_ASSERT(rreq_valid_next_exact, 1'b1 |=> rreq_valid_o == $past(rreq_valid_next_o))
  `DORL_ASSERT(rreq_next_exact, rreq_valid_next_o |=> rreq_o == $past(rreq_next_o))
  `DORL_ASSERT(rreq_ready_needs_valid, rreq_ready_i |-> rreq_valid_o)
  `DORL_ASSERT(r_held, rvalid_o && !rready_i |=> rvalid_o && $stable
                       ({rid_o, rdata_o, rresp_o, rlast_o, ruser_o}))
  `DORL_ASSERT(r_count_nonzero, r_valid_q |-> r_count != '0)
  `DORL_ASSERT(r_poison_is_slverr, r_valid_q && r_poison_q |-> r_resp_q == AxiSlvErr)
  `DORL_ASSERT_KNOWN(rready_known, rready_i)
  `DORL_ASSERT_KNOWN(rsp_valid_known, rsp_valid_i)

endmodule
