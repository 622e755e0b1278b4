`include "dorl_assert.svh"

module dorl_evict_w
  import dorl_pkg::*;
#(
    localparam int unsigned EntryW = CodeBits + WordBytes
) (
    input logic clk_i,
    input logic rst_ni,

    input logic line_valid_i,
    input logic line_poison_i,
    output logic line_read_o,
    input logic [WordsPerLine-1:0][EntryW-1:0] line_data_i,

    output logic mem_wvalid_o,
    input logic mem_wready_i,
    output logic [AxiDataW-1:0] mem_wdata_o,
    output logic [AxiStrbW-1:0] mem_wstrb_o,
    output logic mem_wlast_o,
    output logic mem_wuser_o
);

  logic line_free;
  logic line_held_q;
  logic line_beat_q;
  logic [WordsPerLine-1:0] line_sel_q;
  logic line_poison_q;
  logic beat_move;
  logic out_load;
  logic [EntryW-1:0] word;
  ecc_syn_t [WordsPerLine-1:0] unused_syn;
  logic [WordsPerLine-1:0] clean;
  logic w_valid_q;
  logic [WordBits-1:0] w_data_q;
  logic [WordBytes-1:0] w_strb_q;
  logic w_last_q;
  logic w_user_q;

  // Both words of a line are read together and stay in the RAM outputs until the last beat has
  // moved to the W register, which is also the cycle that reads the next line, so a bad word
  // anywhere sets WUSER on both beats.
  assign out_load = !w_valid_q || mem_wready_i;
  assign beat_move = line_held_q && out_load;
  assign line_free = !line_held_q || (beat_move && line_beat_q);
  assign line_read_o = line_valid_i && line_free;

  // the beat is also kept as a one-hot word select, so each W bit is one AND-OR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_held_q <= 1'b0;
      line_beat_q <= 1'b0;
      line_sel_q  <= 2'b01;
    end else if (line_read_o) begin
      line_held_q <= 1'b1;
      line_beat_q <= 1'b0;
      line_sel_q  <= 2'b01;
    end else if (beat_move) begin
      line_held_q <= !line_beat_q;
      line_beat_q <= 1'b1;
      line_sel_q  <= 2'b10;
    end
  end

  always_ff @(posedge clk_i) begin
    if (line_read_o) begin
      line_poison_q <= line_poison_i;
    end
  end

  always_comb begin
    word = '0;
    for (int w = 0; w < WordsPerLine; w++) begin
      word |= {EntryW{line_sel_q[w]}} & line_data_i[w];
    end
  end

  for (genvar w = 0; w < WordsPerLine; w++) begin : gen_chk
    dorl_ecc_syn u_syn (
        .code_i(line_data_i[w][CodeBits-1:0]),
        .syn_o (unused_syn[w]),
        .zero_o(clean[w])
    );
  end

  // W register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_last_q  <= 1'b0;
    end else if (out_load) begin
      w_valid_q <= line_held_q;
      w_last_q  <= line_held_q && line_beat_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_move) begin
      w_data_q <= word[WordBits-1:0];
      w_strb_q <= word[EntryW-1:CodeBits];
      w_user_q <= line_poison_q || !(&clean);
    end
  end

  assign mem_wvalid_o = w_valid_q;
  assign mem_wdata_o  = w_data_q;
  assign mem_wstrb_o  = w_strb_q;
  assign mem_wlast_o  = w_last_q;
  assign mem_wuser_o  = w_user_q;

  `DORL_ASSERT_KNOWN(wready_known, mem_wready_i)
  `DORL_ASSERT(line_sel_matches, line_sel_q == (line_beat_q ? 2'b10 : 2'b01))
  `DORL_ASSERT(w_kept, mem_wvalid_o && !mem_wready_i |=> mem_wvalid_o)
  `DORL_ASSERT(w_stable, mem_wvalid_o && !mem_wready_i |=> $stable({mem_wdata_o, mem_wstrb_o,
                                                                    mem_wlast_o, mem_wuser_o}))

`ifdef DORL_ASSERT_ON
  logic wuser_first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wuser_first_q <= 1'b0;
    end else if (mem_wvalid_o && mem_wready_i && !mem_wlast_o) begin
      wuser_first_q <= mem_wuser_o;
    end
  end

  `DORL_ASSERT(wuser_per_line, mem_wvalid_o && mem_wlast_o |-> mem_wuser_o == wuser_first_q)
`endif

endmodule
