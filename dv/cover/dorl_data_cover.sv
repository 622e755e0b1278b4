module dorl_data_cover
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic dop_valid_i,
    input data_op_t dop_i,
    input logic dop_ready_o,
    input logic hop_valid_i,
    input data_op_t hop_i,
    input logic hop_ready_o,
    input logic sop_dop_valid_i,
    input data_op_t sop_dop_i,
    input logic sop_dop_ready_o,
    input logic devt_valid_o,
    input data_evt_t devt_o,
    input logic data_err_valid_o,
    input err_evt_t data_err_o
);

  typedef enum logic [1:0] {
    KindDemand,
    KindVictim,
    KindScrub,
    KindRmw
  } read_kind_e;

  function automatic read_kind_e kind_of(data_op_e op);
    unique case (op)
      DoRdVictim, DoRdKeep: return KindVictim;
      DoRdScrub: return KindScrub;
      DoWrLbuf: return KindRmw;
      default: return KindDemand;
    endcase
  endfunction

  // Each op is remembered by its tracker for the line event and by its set and way for the word
  // events, because an error event carries no tracker number. A line write that follows a read of
  // the same way within ReadCycles does not replace it, because the read's errors are still on
  // their way.
  localparam int unsigned LineIdxW = SetW + WayW;
  localparam int unsigned ReadCycles = 32;

  read_kind_e kind_by_trk_q[2**TrkW];
  read_kind_e kind_by_line_q[2**LineIdxW];
  logic evict_by_line_q[2**LineIdxW];
  logic [31:0] time_by_line_q[2**LineIdxW];
  logic [31:0] now_q;
  logic dop_take;
  logic sop_take;
  logic hop_take;
  logic [LineIdxW-1:0] hop_line;
  logic dop_keep;
  logic [LineIdxW-1:0] dop_line;
  logic [LineIdxW-1:0] sop_line;

  assign dop_take = dop_valid_i && dop_ready_o;
  assign sop_take = sop_dop_valid_i && sop_dop_ready_o;
  assign hop_take = hop_valid_i && hop_ready_o;
  assign hop_line = {hop_i.set, hop_i.way};
  assign dop_line = {dop_i.set, dop_i.way};
  assign sop_line = {sop_dop_i.set, sop_dop_i.way};
  assign dop_keep = dop_i.op == DoWrLbuf && kind_by_line_q[dop_line] != KindRmw &&
      now_q - time_by_line_q[dop_line] < ReadCycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dop_take) begin
      kind_by_trk_q[dop_i.trk] <= kind_of(dop_i.op);
    end
    if (dop_take && !dop_keep) begin
      kind_by_line_q[dop_line] <= kind_of(dop_i.op);
      evict_by_line_q[dop_line] <= dop_i.op == DoRdVictim && !dop_i.maint;
      time_by_line_q[dop_line] <= now_q;
    end
    if (hop_take) begin
      kind_by_trk_q[hop_i.trk] <= KindDemand;
      kind_by_line_q[hop_line] <= KindDemand;
      evict_by_line_q[hop_line] <= 1'b0;
      time_by_line_q[hop_line] <= now_q;
    end
    if (sop_take) begin
      kind_by_trk_q[sop_dop_i.trk] <= kind_of(sop_dop_i.op);
      kind_by_line_q[sop_line] <= kind_of(sop_dop_i.op);
      evict_by_line_q[sop_line] <= sop_dop_i.op == DoRdVictim && !sop_dop_i.maint;
      time_by_line_q[sop_line] <= now_q;
    end
  end

  // outcome of each word
  read_kind_e line_kind;
  read_kind_e word_kind;
  logic line_clean;
  logic word_fixed1;
  logic word_fixed2;
  logic word_ue;

  assign line_kind = kind_by_trk_q[devt_o.trk];
  assign word_kind = kind_by_line_q[{data_err_o.set, data_err_o.way}];
  assign line_clean = devt_valid_o && devt_o.status == EccClean;
  assign word_fixed1 = data_err_valid_o && data_err_o.cls == ErrDataCe && data_err_o.syn.parity;
  assign word_fixed2 = data_err_valid_o && data_err_o.cls == ErrDataCe && !data_err_o.syn.parity;
  assign word_ue = data_err_valid_o && data_err_o.cls == ErrDataUe;

  cov_demand_clean: cover property (@(posedge clk_i) disable iff (!rst_ni) line_clean && line_kind == KindDemand);
  cov_demand_fixed1: cover property (@(posedge clk_i) disable iff (!rst_ni) word_fixed1 && word_kind == KindDemand);
  cov_demand_fixed2: cover property (@(posedge clk_i) disable iff (!rst_ni) word_fixed2 && word_kind == KindDemand);
  cov_demand_ue: cover property (@(posedge clk_i) disable iff (!rst_ni) word_ue && word_kind == KindDemand);

  cov_victim_clean: cover property (@(posedge clk_i) disable iff (!rst_ni) line_clean && line_kind == KindVictim);
  cov_victim_fixed1: cover property (@(posedge clk_i) disable iff (!rst_ni) word_fixed1 && word_kind == KindVictim);
  cov_victim_fixed2: cover property (@(posedge clk_i) disable iff (!rst_ni) word_fixed2 && word_kind == KindVictim);
  cov_victim_ue: cover property (@(posedge clk_i) disable iff (!rst_ni) word_ue && word_kind == KindVictim);

  cov_scrub_clean: cover property (@(posedge clk_i) disable iff (!rst_ni) line_clean && line_kind == KindScrub);
  cov_scrub_fixed1: cover property (@(posedge clk_i) disable iff (!rst_ni) word_fixed1 && word_kind == KindScrub);
  cov_scrub_fixed2: cover property (@(posedge clk_i) disable iff (!rst_ni) word_fixed2 && word_kind == KindScrub);
  cov_scrub_ue: cover property (@(posedge clk_i) disable iff (!rst_ni) word_ue && word_kind == KindScrub);

  cov_rmw_clean: cover property (@(posedge clk_i) disable iff (!rst_ni) line_clean && line_kind == KindRmw);
  cov_rmw_fixed1: cover property (@(posedge clk_i) disable iff (!rst_ni) word_fixed1 && word_kind == KindRmw);
  cov_rmw_fixed2: cover property (@(posedge clk_i) disable iff (!rst_ni) word_fixed2 && word_kind == KindRmw);
  cov_rmw_ue: cover property (@(posedge clk_i) disable iff (!rst_ni) word_ue && word_kind == KindRmw);

  // a dirty victim read for an eviction, not for maintenance
  cov_evict_fixed2: cover property (@(posedge clk_i) disable iff (!rst_ni)
                                    word_fixed2 && evict_by_line_q[{data_err_o.set, data_err_o.way}]);

endmodule
