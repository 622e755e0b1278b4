`include "dorl_assert.svh"

module dorl_sop_queue
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic alloc_i,
    input logic [SopW-1:0] alloc_slot_i,
    input logic [WayW-1:0] alloc_way_i,
    output logic room_o,

    input logic rsp_valid_i,
    input logic rsp_done_i,
    input logic rsp_release_i,
    input logic rsp_read_i,
    input logic [TagW-1:0] rsp_tag_i,
    input logic [PartW-1:0] rsp_part_i,
    input logic rsp_poison_i,
    output logic [SopW-1:0] rsp_slot_o,
    output logic [WayW-1:0] rsp_way_o,

    output logic head_valid_o,
    output logic [SopW-1:0] head_slot_o,
    output logic [WayW-1:0] head_way_o,
    output logic [TagW-1:0] head_tag_o,
    output logic [PartW-1:0] head_part_o,
    output logic head_poison_o,
    output logic head_release_o,
    output logic head_read_o,
    input logic release_take_i,
    input logic read_take_i,

    output logic [NumSop-1:0] slot_busy_o
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned PtrW = $clog2(QueueDepth);
  localparam int unsigned CountW = PtrW + 1;

  typedef struct packed {
    logic [SopW-1:0] slot;
    logic [WayW-1:0] way;
    logic done;
    logic [TagW-1:0] tag;
    logic [PartW-1:0] part;
    logic poison;
    logic marker;
    logic read;
  } entry_t;

  entry_t [QueueDepth-1:0] entry_q;
  logic [QueueDepth-1:0] used_q;
  logic [PtrW-1:0] tail_q;
  logic [PtrW-1:0] rsp_ptr_q;
  logic [PtrW-1:0] head_q;
  logic [PtrW-1:0] head_n_q;
  logic [CountW-1:0] count_q;
  logic room_q;
  entry_t head;
  entry_t head_ctl;
  logic pop;
  logic [CountW-1:0] count_d;

  // The control fields of the head are selected by an inverted copy of the pointer, which
  // synthesis keeps apart, so that the wide fields do not load the pick and pop path.
  assign head = entry_q[head_q];
  assign head_ctl = entry_q[~head_n_q];

  // the oldest entry sends its release, then its read, and leaves with its last action
  assign head_valid_o = used_q[~head_n_q] && head_ctl.done;
  assign head_slot_o = head_ctl.slot;
  assign head_way_o = head.way;
  assign head_tag_o = head.tag;
  assign head_part_o = head.part;
  assign head_poison_o = head.poison;
  assign head_release_o = head_ctl.marker;
  assign head_read_o = head_ctl.read;

  logic unused_fields;
  assign unused_fields = ^{head.slot, head.done, head_ctl.way, head_ctl.tag, head_ctl.part,
                           head_ctl.poison};

  assign pop = head_valid_o && (head_ctl.marker ? (release_take_i && !head_ctl.read)
      : (!head_ctl.read || read_take_i));

  // results come back in request order
  assign rsp_slot_o = entry_q[rsp_ptr_q].slot;
  assign rsp_way_o = entry_q[rsp_ptr_q].way;

  assign count_d = count_q + CountW'(alloc_i) - CountW'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      used_q <= '0;
      tail_q <= '0;
      rsp_ptr_q <= '0;
      head_q <= '0;
      head_n_q <= '1;
      count_q <= '0;
      room_q <= 1'b1;
    end else begin
      count_q <= count_d;
      room_q  <= count_d != CountW'(QueueDepth);

      if (alloc_i) begin
        entry_q[tail_q] <= '{slot: alloc_slot_i, way: alloc_way_i, default: '0};
        used_q[tail_q] <= 1'b1;
        tail_q <= tail_q + 1'b1;
      end

      if (rsp_valid_i) begin
        entry_q[rsp_ptr_q].done <= 1'b1;
        if (rsp_done_i) begin
          entry_q[rsp_ptr_q].tag <= rsp_tag_i;
          entry_q[rsp_ptr_q].part <= rsp_part_i;
          entry_q[rsp_ptr_q].poison <= rsp_poison_i;
          entry_q[rsp_ptr_q].marker <= rsp_release_i;
          entry_q[rsp_ptr_q].read <= rsp_read_i;
        end
        rsp_ptr_q <= rsp_ptr_q + 1'b1;
      end

      if (release_take_i) begin
        entry_q[head_q].marker <= 1'b0;
      end
      if (pop) begin
        used_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
        head_n_q <= ~(head_q + 1'b1);
      end
    end
  end

  assign room_o = room_q;

  // each slot compares every entry at once, to keep the entries out of a chain
  always_comb begin
    for (int s = 0; s < NumSop; s++) begin
      logic [QueueDepth-1:0] held;
      for (int e = 0; e < QueueDepth; e++) begin
        held[e] = used_q[e] && (entry_q[e].slot == SopW'(s));
      end
      slot_busy_o[s] = held != '0;
    end
  end

`ifdef DORL_ASSERT_ON
  logic [PtrW-1:0] waiting;

  assign waiting = tail_q - rsp_ptr_q;
`endif

  `DORL_ASSERT(alloc_room, alloc_i |-> room_q)
  `DORL_ASSERT(alloc_free, alloc_i |-> !used_q[tail_q])
  `DORL_ASSERT(rsp_expected, rsp_valid_i |-> used_q[rsp_ptr_q] && !entry_q[rsp_ptr_q].done)
  `DORL_ASSERT(count_matches, 32'(count_q) == $countones(used_q))
  `DORL_ASSERT(head_copy, head_n_q == ~head_q)
  `DORL_ASSERT(release_head, release_take_i |-> head_valid_o && head.marker)
  `DORL_ASSERT(read_head, read_take_i |-> head_valid_o && head.read && !head.marker)
  `DORL_ASSERT(waiting_bounded, 32'(waiting) <= 32'(count_q))
  `DORL_ASSERT_KNOWN(alloc_known, alloc_i)
  `DORL_ASSERT_KNOWN(rsp_valid_known, rsp_valid_i)

endmodule
