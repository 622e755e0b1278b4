`include "dorl_assert.svh"

module dorl_data_wbuf
  import dorl_pkg::*;
#(
    parameter  int unsigned Depth = 4,
    localparam int unsigned IdxW  = $clog2(Depth)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic alloc_valid_i,
    input trk_id_t alloc_trk_i,
    input logic [SetW-1:0] alloc_set_i,
    input logic [WayW-1:0] alloc_way_i,
    input line_addr_t alloc_addr_i,
    output logic full_o,

    input logic [SetW-1:0] chk_set_i,
    input logic [WayW-1:0] chk_way_i,
    output logic chk_hit_o,

    output logic lrd_valid_o,
    output trk_id_t lrd_trk_o,
    input logic lrd_ready_i,
    input code_line_t lrd_data_i,
    input line_mask_t lrd_mask_i,

    output logic rmw_valid_o,
    output logic [IdxW-1:0] rmw_idx_o,
    output logic [SetW-1:0] rmw_set_o,
    output logic [WayW-1:0] rmw_way_o,
    output line_addr_t rmw_addr_o,
    output logic [WordsPerLine-1:0] rmw_words_o,
    input logic rmw_go_i,

    input logic merge_valid_i,
    input logic [IdxW-1:0] merge_idx_i,
    input code_line_t merge_code_i,
    input ecc_status_e merge_status_i,

    output logic head_valid_o,
    output trk_id_t head_trk_o,
    output logic [SetW-1:0] head_set_o,
    output logic [WayW-1:0] head_way_o,
    output logic [WordsPerLine-1:0] head_we_o,
    output code_line_t head_code_o,
    output ecc_status_e head_status_o,
    input logic head_go_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned DataLsb = 0;

  typedef logic [IdxW-1:0] idx_t;
  typedef logic [WordBits-1:0] word_data_t;

  // entries, allocated in op order at the tail and written from the head
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] issued_q;
  logic [Depth-1:0] need_q;
  logic [Depth-1:0] ready_q;
  trk_id_t trk_q[Depth];
  logic [SetW-1:0] set_q[Depth];
  logic [WayW-1:0] way_q[Depth];
  line_addr_t addr_q[Depth];
  logic [WordsPerLine-1:0] full_q[Depth];
  logic [WordsPerLine-1:0] part_q[Depth];
  ecc_status_e status_q[Depth];
  code_line_t code_q[Depth];
  line_mask_t mask_q[Depth];
  idx_t head_q;
  idx_t tail_q;
  logic [CountW-1:0] count_q;

  logic lrd_found;
  idx_t lrd_idx;
  logic lrd_take;
  logic [LbufRdLatency-1:0] arr_valid_q;
  idx_t arr_idx_q[LbufRdLatency];
  logic arrive;
  idx_t arrive_idx;

  logic [WordsPerLine-1:0] arr_full;
  logic [WordsPerLine-1:0] arr_part;
  logic [WordsPerLine-1:0] arr_bad;
  ecc_syn_t [WordsPerLine-1:0] arr_syn_unused;
  logic [WordsPerLine-1:0] arr_zero;
  logic arr_err;

  idx_t age[Depth];
  logic rmw_found;
  idx_t rmw_idx;
  logic rmw_block;

  code_line_t merged_code;
  ecc_status_e merged_status;

  // pointers wrap by overflow
  if ((1 << IdxW) != Depth || Depth < 2) begin : g_depth_check
    $error("dorl_data_wbuf needs a power-of-two depth of at least 2");
  end

  function automatic ecc_status_e worse(ecc_status_e a, ecc_status_e b);
    return (a > b) ? a : b;
  endfunction

  assign full_o = (count_q == CountW'(Depth));

  // same set and way as an op in the buffer
  always_comb begin
    chk_hit_o = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      if (valid_q[i] && set_q[i] == chk_set_i && way_q[i] == chk_way_i) begin
        chk_hit_o = 1'b1;
      end
    end
  end

  // line buffer read, oldest entry first
  always_comb begin
    lrd_found = 1'b0;
    lrd_idx   = '0;
    for (int o = Depth - 1; o >= 0; o--) begin
      if (valid_q[head_q+idx_t'(o)] && !issued_q[head_q+idx_t'(o)]) begin
        lrd_found = 1'b1;
        lrd_idx   = head_q + idx_t'(o);
      end
    end
  end

  assign lrd_valid_o = lrd_found;
  assign lrd_trk_o = trk_q[lrd_idx];
  assign lrd_take = lrd_valid_o && lrd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arr_valid_q <= '0;
      for (int s = 0; s < LbufRdLatency; s++) begin
        arr_idx_q[s] <= '0;
      end
    end else begin
      arr_valid_q[0] <= lrd_take;
      arr_idx_q[0]   <= lrd_idx;
      for (int s = 1; s < LbufRdLatency; s++) begin
        arr_valid_q[s] <= arr_valid_q[s-1];
        arr_idx_q[s]   <= arr_idx_q[s-1];
      end
    end
  end

  assign arrive = arr_valid_q[LbufRdLatency-1];
  assign arrive_idx = arr_idx_q[LbufRdLatency-1];

  // classify the returned line and check its codewords
  for (genvar w = 0; w < WordsPerLine; w++) begin : g_arr
    assign arr_full[w] = &lrd_mask_i[w*WordBytes+:WordBytes];
    assign arr_part[w] = |lrd_mask_i[w*WordBytes+:WordBytes] && !arr_full[w];

    dorl_ecc_syn u_syn (
        .code_i(lrd_data_i[w]),
        .syn_o (arr_syn_unused[w]),
        .zero_o(arr_zero[w])
    );

    assign arr_bad[w] = (arr_full[w] || arr_part[w]) && !arr_zero[w];
  end

  // a bad codeword from the line buffer poisons the line and is not an array error
  assign arr_err = arrive && |arr_bad;

  // oldest entry that still needs its read-modify-write read
  always_comb begin
    rmw_found = 1'b0;
    rmw_idx   = '0;
    for (int o = Depth - 1; o >= 0; o--) begin
      if (need_q[head_q+idx_t'(o)]) begin
        rmw_found = 1'b1;
        rmw_idx   = head_q + idx_t'(o);
      end
    end
  end

  // an older unwritten op to the same set and way must land first
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      age[i] = idx_t'(i) - head_q;
    end
  end

  always_comb begin
    rmw_block = 1'b0;
    for (int i = 0; i < Depth; i++) begin
      if (valid_q[i] && age[i] < age[rmw_idx] && set_q[i] == set_q[rmw_idx] &&
          way_q[i] == way_q[rmw_idx]) begin
        rmw_block = 1'b1;
      end
    end
  end

  assign rmw_valid_o = rmw_found && !rmw_block;
  assign rmw_idx_o   = rmw_idx;
  assign rmw_set_o   = set_q[rmw_idx];
  assign rmw_way_o   = way_q[rmw_idx];
  assign rmw_addr_o  = addr_q[rmw_idx];
  assign rmw_words_o = part_q[rmw_idx];

  // merge new bytes over the stored word and re-encode
  for (genvar w = 0; w < WordsPerLine; w++) begin : g_merge
    word_data_t stored;
    word_data_t fresh;
    word_data_t merged;

    assign stored = merge_code_i[w][DataLsb+:WordBits];
    assign fresh  = code_q[merge_idx_i][w][DataLsb+:WordBits];

    for (genvar b = 0; b < WordBytes; b++) begin : g_byte
      assign merged[8*b+:8] = mask_q[merge_idx_i][w*WordBytes+b] ? fresh[8*b+:8] : stored[8*b+:8];
    end

    dorl_ecc_enc u_enc (
        .data_i(merged),
        .code_o(merged_code[w])
    );
  end

  assign merged_status = worse(status_q[merge_idx_i], merge_status_i);

  // head write
  assign head_valid_o = valid_q[head_q] && ready_q[head_q];
  assign head_trk_o = trk_q[head_q];
  assign head_set_o = set_q[head_q];
  assign head_way_o = way_q[head_q];
  assign head_we_o = full_q[head_q] | part_q[head_q];
  assign head_code_o = code_q[head_q];
  assign head_status_o = status_q[head_q];

  // entry control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      issued_q <= '0;
      need_q   <= '0;
      ready_q  <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      for (int i = 0; i < Depth; i++) begin
        trk_q[i] <= '0;
        set_q[i] <= '0;
        way_q[i] <= '0;
        addr_q[i] <= '0;
        full_q[i] <= '0;
        part_q[i] <= '0;
        status_q[i] <= EccClean;
      end
    end else begin
      if (lrd_take) begin
        issued_q[lrd_idx] <= 1'b1;
      end

      if (arrive) begin
        need_q[arrive_idx]   <= |arr_part;
        ready_q[arrive_idx]  <= !(|arr_part);
        full_q[arrive_idx]   <= arr_full;
        part_q[arrive_idx]   <= arr_part;
        status_q[arrive_idx] <= arr_err ? EccUncorrectable : EccClean;
      end

      if (rmw_go_i) begin
        need_q[rmw_idx] <= 1'b0;
      end

      if (merge_valid_i) begin
        ready_q[merge_idx_i]  <= 1'b1;
        status_q[merge_idx_i] <= merged_status;
      end

      if (head_go_i) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end

      if (alloc_valid_i) begin
        valid_q[tail_q] <= 1'b1;
        issued_q[tail_q] <= 1'b0;
        need_q[tail_q] <= 1'b0;
        ready_q[tail_q] <= 1'b0;
        trk_q[tail_q] <= alloc_trk_i;
        set_q[tail_q] <= alloc_set_i;
        way_q[tail_q] <= alloc_way_i;
        addr_q[tail_q] <= alloc_addr_i;
        tail_q <= tail_q + 1'b1;
      end

      if (alloc_valid_i && !head_go_i) begin
        count_q <= count_q + 1'b1;
      end else if (head_go_i && !alloc_valid_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // line data
  always_ff @(posedge clk_i) begin
    if (arrive) begin
      code_q[arrive_idx] <= lrd_data_i;
      mask_q[arrive_idx] <= lrd_mask_i;
    end
    if (merge_valid_i) begin
      for (int w = 0; w < WordsPerLine; w++) begin
        if (part_q[merge_idx_i][w]) begin
          code_q[merge_idx_i][w] <= merged_code[w];
        end
      end
    end
  end

  `DORL_ASSERT(alloc_has_room, alloc_valid_i |-> !full_o)
  `DORL_ASSERT(count_matches, 32'(count_q) == 32'($countones(valid_q)))
  `DORL_ASSERT(arrive_issued, arrive |-> valid_q[arrive_idx] && issued_q[arrive_idx])
  `DORL_ASSERT(arrive_once, arrive |-> !need_q[arrive_idx] && !ready_q[arrive_idx])
  `DORL_ASSERT(rmw_go_valid, rmw_go_i |-> rmw_valid_o)
  `DORL_ASSERT(need_is_valid, (need_q & ~(valid_q & issued_q)) == '0)
  `DORL_ASSERT(merge_sent, merge_valid_i |-> valid_q[merge_idx_i] && !need_q[merge_idx_i])
  `DORL_ASSERT(merge_once, merge_valid_i |-> !ready_q[merge_idx_i] && (part_q[merge_idx_i] != '0))
  `DORL_ASSERT(head_go_ready, head_go_i |-> head_valid_o)
  `DORL_ASSERT(lrd_held, lrd_valid_o && !lrd_ready_i |=> lrd_valid_o && $stable(lrd_trk_o))
  `DORL_ASSERT_KNOWN(lrd_valid_known, lrd_valid_o)
  `DORL_ASSERT_KNOWN(head_valid_known, head_valid_o)

endmodule
