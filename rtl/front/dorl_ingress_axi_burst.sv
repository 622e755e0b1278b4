`include "dorl_assert.svh"

module dorl_ingress_axi_burst
  import dorl_pkg::*;
#(
    parameter bit IsWrite = 1'b0,
    parameter int unsigned BurstTagW = 1,
    localparam int unsigned BeatW = 9
) (
    input logic clk_i,
    input logic rst_ni,

    input logic ax_valid_i,
    output logic ax_ready_o,
    input logic [SubIdW-1:0] ax_id_i,
    input logic [AddrW-1:0] ax_addr_i,
    input logic [7:0] ax_len_i,
    input logic [2:0] ax_size_i,
    input logic [1:0] ax_burst_i,
    input logic [AxUserW-1:0] ax_user_i,
    input logic [BurstTagW-1:0] ax_tag_i,
    input logic room_i,
    output logic accept_o,

    output logic item_valid_o,
    output logic [SubIdW-1:0] item_id_o,
    output logic [BurstTagW-1:0] item_tag_o,
    output line_addr_t item_line_o,
    output logic [LineOffW-1:0] item_off_o,
    output logic [2:0] item_size_o,
    output logic [LineOffW-1:0] item_wrap_o,
    output logic [BeatW-1:0] item_beats_o,
    output logic item_last_o,
    output logic item_refused_o,
    output logic item_held_o,
    output logic item_revisit_o,
    output logic [PartW-1:0] item_part_o,
    output logic [2:0] item_op_o,
    output logic item_stash_o,
    output logic [StashTgtW-1:0] item_stash_tgt_o,
    input logic item_done_i,
    input logic beat_done_i,
    output logic valid_next_o,
    output logic refused_next_o,
    output logic revisit_next_o,
    output line_addr_t line_next_o,
    output logic [PartW-1:0] part_next_o,

    input logic [PartW:0] part_count_i,
    input logic init_done_i
);

  localparam int unsigned PageOffW = 12;
  localparam int unsigned SpanW = 14;
  localparam int unsigned MaxSize = 5;

  typedef struct packed {
    logic [SubIdW-1:0] id;
    logic [AddrW-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [AxUserW-1:0] user;
    logic [BurstTagW-1:0] tag;
  } ax_t;

  typedef struct packed {
    logic refused;
    logic [SubIdW-1:0] id;
    logic [BurstTagW-1:0] tag;
    line_addr_t line;
    logic [LineOffW-1:0] off;
    logic [BeatW-1:0] rem;
    logic [2:0] size;
    logic narrow_wrap;
    logic wide_wrap;
    logic held;
    logic [LineOffW-1:0] wrap;
    logic [2:0] line_wrap;
    logic [2:0] start;
    logic [PartW-1:0] part;
    logic [2:0] op;
    logic stash;
    logic [StashTgtW-1:0] stash_tgt;
  } burst_t;

  logic ready_q;
  logic skid_valid_q;
  ax_t skid_q;
  logic valid_q;
  logic first_q;
  logic last_q;
  burst_t cur_q;

  ax_t port_ax;
  ax_t load_ax;
  burst_t load_burst;
  logic handshake;
  logic burst_end;
  logic free;
  logic load;
  logic skid_valid_d;
  logic valid_d;

  logic [LineOffW-1:0] unit;
  logic [LineOffW-1:0] off_aligned;
  logic [LineOffW:0] to_end;
  logic [BeatW-1:0] beats;
  logic [LineOffW-1:0] off_step;
  line_addr_t line_step;
  logic line_end;
  logic last_d;
  logic stepping;
  logic [2:0] line_low_next;

  assign port_ax = '{
          id: ax_id_i,
          addr: ax_addr_i,
          len: ax_len_i,
          size: ax_size_i,
          burst: ax_burst_i,
          user: ax_user_i,
          tag: ax_tag_i
      };

  // checks and decode of one burst
  function automatic burst_t decode(ax_t ax, logic [PartW:0] part_count);
    ax_user_t user;
    logic [2:0] size;
    logic [BeatW-1:0] count;
    logic [SpanW-1:0] span;
    logic [PageOffW-1:0] low_mask;
    logic [SpanW-1:0] end_off;
    logic crosses;
    logic is_incr;
    logic is_wrap;
    logic size_ok;
    logic wrap_ok;
    logic op_ok;
    logic part_ok;
    burst_t b;

    user = ax_user_t'(ax.user);
    size = (ax.size > 3'(MaxSize)) ? 3'(MaxSize) : ax.size;
    count = BeatW'(ax.len) + 1'b1;
    span = SpanW'(count) << size;
    low_mask = (PageOffW'(1) << size) - 1'b1;

    // The offset of the last byte is the aligned start plus the span less one. It is formed with a
    // single add, because the page check feeds the refusal and from there the port's offer.
    end_off = SpanW'(ax.addr[PageOffW-1:0] | low_mask) + (SpanW'(ax.len) << size);
    crosses = (end_off >> PageOffW) != '0;

    is_incr = (ax.burst == BurstIncr);
    is_wrap = (ax.burst == BurstWrap);
    size_ok = (ax.size <= 3'(MaxSize));
    wrap_ok = (ax.len == 8'd1 || ax.len == 8'd3 || ax.len == 8'd7 || ax.len == 8'd15) &&
              ((ax.addr[PageOffW-1:0] & low_mask) == '0);
    if (IsWrite) begin
      op_ok = (user.op <= AxOpInv) && !(user.stash && user.op != AxOpNormal);
    end else begin
      op_ok = (user.op == AxOpNormal) && !user.stash;
    end
    part_ok = {1'b0, user.part} < part_count;

    b.refused = !(is_incr || is_wrap) || !size_ok || (is_wrap && !wrap_ok) ||
                (is_incr && crosses) || !op_ok || !part_ok;
    b.id = ax.id;
    b.tag = ax.tag;
    b.line = ax.addr[AddrW-1:LineOffW];
    b.off = ax.addr[LineOffW-1:0];
    b.rem = count;
    b.size = size;

    // wraps of up to a line stay in their line, wider ones step over lines
    b.narrow_wrap = !b.refused && is_wrap && (span <= SpanW'(LineBytes));
    b.wide_wrap = !b.refused && is_wrap && (span > SpanW'(LineBytes));

    // A wide wrap that starts inside a line comes back to that line at its
    // end. The line is requested once and both visits use its data.
    b.held = b.wide_wrap && (ax.addr[LineOffW-1:0] != '0);
    b.wrap = b.narrow_wrap ? LineOffW'(span - 1'b1) : '1;
    b.line_wrap = 3'((span >> LineOffW) - 1'b1);
    b.start = ax.addr[LineOffW+:3];
    b.part = user.part;
    b.op = user.op;
    b.stash = user.stash;
    b.stash_tgt = user.stash_tgt;
    return b;
  endfunction

  // whether the burst's remaining beats fit in the line from this offset on
  function automatic logic ends_in_line(logic [LineOffW-1:0] off, logic [2:0] size,
                                        logic [BeatW-1:0] rem);
    logic [LineOffW-1:0] step;
    logic [  LineOffW:0] room;
    step = LineOffW'(1) << size;
    room = (7'(LineBytes) - {1'b0, off & ~(step - 1'b1)}) >> size;
    return BeatW'(room) >= rem;
  endfunction

  // skid register and current burst
  assign handshake = ax_valid_i && ready_q;
  assign free = !valid_q || burst_end;
  assign load = free && (skid_valid_q || handshake);
  assign load_ax = skid_valid_q ? skid_q : port_ax;
  assign load_burst = decode(load_ax, part_count_i);
  assign skid_valid_d = skid_valid_q ? !free : (handshake && !free);
  assign valid_d = load || (valid_q && !burst_end);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      skid_valid_q <= 1'b0;
      skid_q <= '0;
      valid_q <= 1'b0;
      first_q <= 1'b0;
      last_q <= 1'b0;
      cur_q <= '0;
    end else begin
      ready_q <= init_done_i && !skid_valid_d && room_i;
      skid_valid_q <= skid_valid_d;
      if (handshake && !free) begin
        skid_q <= port_ax;
      end

      valid_q <= valid_d;
      last_q  <= last_d;
      if (load) begin
        cur_q   <= load_burst;
        first_q <= 1'b1;
      end else if (item_done_i) begin
        cur_q.rem <= cur_q.rem - beats;
        cur_q.line <= line_step;
        cur_q.off <= '0;
        first_q <= 1'b0;
      end else if (beat_done_i) begin
        cur_q.rem <= cur_q.rem - 1'b1;
        cur_q.off <= off_step;
        if (line_end) begin
          cur_q.line <= line_step;
          first_q <= 1'b0;
        end
      end
    end
  end

  // beats of the current line
  assign unit = LineOffW'(1) << cur_q.size;
  assign off_aligned = cur_q.off & ~(unit - 1'b1);
  assign to_end = (7'(LineBytes) - {1'b0, off_aligned}) >> cur_q.size;

  always_comb begin
    if (cur_q.refused || cur_q.narrow_wrap) begin
      beats = cur_q.rem;
    end else if (BeatW'(to_end) < cur_q.rem) begin
      beats = BeatW'(to_end);
    end else begin
      beats = cur_q.rem;
    end
  end

  assign line_end  = (beats == BeatW'(1));
  assign burst_end = (item_done_i && last_q) || (beat_done_i && (cur_q.rem == BeatW'(1)));

  // The last-item flag is formed for the next state of the burst and kept in a register. The
  // end of a read burst then waits only for the take of its line, not for the beat count of
  // the line, because that path continues through the read unit into the port's offer register.
  always_comb begin
    if (load) begin
      last_d = load_burst.refused || load_burst.narrow_wrap ||
          ends_in_line(load_burst.off, load_burst.size, load_burst.rem);
    end else if (item_done_i) begin
      last_d = cur_q.refused || cur_q.narrow_wrap ||
          ends_in_line('0, cur_q.size, cur_q.rem - beats);
    end else if (beat_done_i) begin
      last_d = cur_q.refused || cur_q.narrow_wrap ||
          ends_in_line(off_step, cur_q.size, cur_q.rem - 1'b1);
    end else begin
      last_d = last_q;
    end
  end

  // next beat and next line
  assign off_step = (cur_q.off & ~cur_q.wrap) | ((off_aligned + unit) & cur_q.wrap);

  always_comb begin
    line_step = cur_q.line;
    if (cur_q.wide_wrap) begin
      line_step[2:0] = (cur_q.line[2:0] & ~cur_q.line_wrap) |
                       ((cur_q.line[2:0] + 1'b1) & cur_q.line_wrap);
    end else begin
      line_step[LineOffW-1:0] = cur_q.line[LineOffW-1:0] + 1'b1;
    end
  end

  // refused and revisit flags of the item in the next cycle
  assign stepping = item_done_i || (beat_done_i && line_end);
  assign line_low_next = stepping ? line_step[2:0] : cur_q.line[2:0];
  assign refused_next_o = load ? load_burst.refused : cur_q.refused;
  assign revisit_next_o = !load && cur_q.held && (stepping || !first_q) &&
                          (line_low_next == cur_q.start);

  // line and partition of the item in the next cycle
  assign line_next_o = load ? load_burst.line : (stepping ? line_step : cur_q.line);
  assign part_next_o = load ? load_burst.part : cur_q.part;

  assign ax_ready_o = ready_q;
  assign accept_o = handshake;
  assign valid_next_o = valid_d;

  assign item_valid_o = valid_q;
  assign item_id_o = cur_q.id;
  assign item_tag_o = cur_q.tag;
  assign item_line_o = cur_q.line;
  assign item_off_o = cur_q.off;
  assign item_size_o = cur_q.size;
  assign item_wrap_o = cur_q.wrap;
  assign item_beats_o = beats;
  assign item_last_o = last_q;
  assign item_refused_o = cur_q.refused;
  assign item_held_o = cur_q.held && first_q;
  assign item_revisit_o = cur_q.held && !first_q && (cur_q.line[2:0] == cur_q.start);
  assign item_part_o = cur_q.part;
  assign item_op_o = cur_q.op;
  assign item_stash_o = cur_q.stash;
  assign item_stash_tgt_o = cur_q.stash_tgt;

  `DORL_ASSERT(skid_not_overwritten, handshake |-> !skid_valid_q)
  `DORL_ASSERT(no_accept_before_init, !init_done_i |-> !ready_q)
  `DORL_ASSERT(step_needs_item, (item_done_i || beat_done_i) |-> valid_q)
  `DORL_ASSERT(one_step_kind, !(item_done_i && beat_done_i))
  `DORL_ASSERT(item_has_beats, valid_q |-> beats != '0)
  `DORL_ASSERT(
      stays_in_page,
      valid_q && !cur_q.refused && (item_done_i || (beat_done_i && line_end)) && !burst_end |-> line_step[LineAddrW-1:LineOffW] == cur_q.line[LineAddrW-1:LineOffW])
  `DORL_ASSERT(wrap_within_line, valid_q && cur_q.narrow_wrap |-> item_last_o)
  `DORL_ASSERT(last_exact, valid_q |-> last_q == (beats == cur_q.rem))
  `DORL_ASSERT(refused_next_exact, valid_d |=> item_refused_o == $past(refused_next_o))
  `DORL_ASSERT(revisit_next_exact, valid_d |=> item_revisit_o == $past(revisit_next_o))
  `DORL_ASSERT(line_next_exact, valid_d |=> item_line_o == $past(line_next_o))
  `DORL_ASSERT(part_next_exact, valid_d |=> item_part_o == $past(part_next_o))
  `DORL_ASSERT_KNOWN(ax_valid_known, ax_valid_i)
  `DORL_ASSERT(ax_fields_known, ax_valid_i |-> !$isunknown(port_ax))

endmodule
