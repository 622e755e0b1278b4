module dorl_trk_check
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic req_valid_i,
    input line_req_t req_i,
    input logic adm_wr_valid_o,
    input trk_id_t adm_wr_trk_o,
    input logic tp_req_valid_o,
    input tp_req_t tp_req_o,
    input logic tp_req_ready_i,
    input logic tp_rsp_valid_i,
    input tp_rsp_t tp_rsp_i,
    input logic crsp_valid_o,
    input line_rsp_t crsp_o,
    input logic crsp_ready_i,
    input logic lrsp_req_valid_o,
    input lbuf_rsp_req_t lrsp_req_o,
    input logic lrsp_req_ready_i,
    input logic rsv_timeout_o,
    input logic sop_open_valid_i,
    input logic [SopW-1:0] sop_open_slot_i,
    input logic [SetW-1:0] sop_open_set_i,
    input logic [NumSop-1:0] sop_active_i,
    input logic [NumSop-1:0][SetW-1:0] sop_set_i,
    input logic [NumTrk-1:0] tp_wait_i,
    input logic [NumTrk-1:0] issue_ok_i,
    input logic [NumTrk-1:0] trk_active_i,
    input logic [NumTrk-1:0][PortW-1:0] trk_port_i,
    input logic [NumTrk-1:0] trk_reserved_i,
    input logic [NumTrk-1:0][PortW+SrcW-1:0] trk_rsv_src_i,
    input logic rsv_grant_i,
    input trk_id_t rsv_grant_trk_i,
    input logic [PortW+SrcW-1:0] rsv_grant_src_i,
    input logic [TrkW:0] free_count_i,
    input logic [NumPorts-1:0][TrkW:0] port_count_i
);

  // a tracker left undecided this long is taken as a hang
  localparam int unsigned HangCycles = 20000;
  localparam int unsigned AgeW = $clog2(HangCycles + 1);
  localparam int unsigned KeyW = PortW + SrcW + TxnW;
  localparam int unsigned WaitW = 4;

  logic [NumTrk-1:0] undecided_q;
  logic [NumTrk-1:0] lookup_q;
  logic [NumTrk-1:0][NumTrk-1:0] older_q;
  line_addr_t [NumTrk-1:0] line_q;
  logic [NumTrk-1:0] write_class_q;
  logic [NumTrk-1:0][NumSop-1:0] behind_sop_q;
  logic [NumTrk-1:0][AgeW-1:0] age_q;

  // a request admitted in the cycle of an open is older than that step, and one admitted in the
  // next cycle is behind it even while sop_active has not risen yet
  logic [NumSop-1:0] open_now;
  logic [NumSop-1:0] open_last_q;
  logic [SetW-1:0] open_set_q;

  logic tp_take;
  logic trk_result;
  logic decide;
  trk_id_t decide_trk;

  assign tp_take = tp_req_valid_o && tp_req_ready_i && (32'(tp_req_o.trk) < NumTrk);
  assign trk_result = tp_rsp_valid_i && (32'(tp_rsp_i.trk) < NumTrk);
  assign decide = trk_result && lookup_q[tp_rsp_i.trk] &&
      !(tp_rsp_i.result inside {TpPark, TpReplay});
  assign decide_trk = tp_rsp_i.trk;

  always_comb begin
    for (int k = 0; k < NumSop; k++) begin
      open_now[k] = sop_open_valid_i && (sop_open_slot_i == SopW'(k));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_last_q <= '0;
      open_set_q  <= '0;
    end else begin
      open_last_q <= open_now;
      open_set_q  <= sop_open_set_i;
    end
  end

  // admission order among the undecided trackers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      undecided_q <= '0;
      lookup_q <= '0;
      older_q <= '0;
      line_q <= '0;
      write_class_q <= '0;
      behind_sop_q <= '0;
      age_q <= '0;
    end else begin
      for (int n = 0; n < NumTrk; n++) begin
        age_q[n] <= undecided_q[n] ? age_q[n] + 1'b1 : '0;
        for (int k = 0; k < NumSop; k++) begin
          if (!sop_active_i[k] || (sop_open_valid_i && sop_open_slot_i == SopW'(k))) begin
            behind_sop_q[n][k] <= 1'b0;
          end
        end
      end
      if (trk_result) lookup_q[tp_rsp_i.trk] <= 1'b0;
      if (tp_take) lookup_q[tp_req_o.trk] <= (tp_req_o.kind == TpLookup);
      if (decide) begin
        undecided_q[decide_trk] <= 1'b0;
        for (int m = 0; m < NumTrk; m++) older_q[decide_trk][m] <= 1'b0;
      end
      if (adm_wr_valid_o) begin
        undecided_q[adm_wr_trk_o] <= 1'b1;
        line_q[adm_wr_trk_o] <= req_i.addr;
        write_class_q[adm_wr_trk_o] <= (req_i.op != OpRead);
        for (int m = 0; m < NumTrk; m++) begin
          older_q[m][adm_wr_trk_o] <= undecided_q[m] && !(decide && decide_trk == trk_id_t'(m));
        end
        for (int k = 0; k < NumSop; k++) begin
          behind_sop_q[adm_wr_trk_o][k] <= (sop_active_i[k] && !open_now[k] &&
              (sop_set_i[k] == set_of(req_i.addr))) ||
              (open_last_q[k] && (open_set_q == set_of(req_i.addr)));
        end
      end
    end
  end

  logic [NumTrk-1:0] older_write_of_line;
  logic [NumTrk-1:0] older_of_set;
  always_comb begin
    for (int m = 0; m < NumTrk; m++) begin
      older_of_set[m] = older_q[m][decide_trk] && undecided_q[m] &&
          (set_of(line_q[m]) == set_of(line_q[decide_trk]));
      older_write_of_line[m] = older_of_set[m] && write_class_q[m] &&
          (line_q[m] == line_q[decide_trk]);
    end
  end

  order_line_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(decide && write_class_q[decide_trk]) || older_write_of_line == '0)
  else $error("write-class request decided ahead of an older one of its line");

  order_line_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(decide && !write_class_q[decide_trk]) || older_write_of_line == '0)
  else $error("read decided ahead of an older write-class request of its line");

  order_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !decide || (older_of_set == '0 && behind_sop_q[decide_trk] == '0))
  else $error("request decided ahead of an older request or open step of its set");

  // a waiting lookup once allowed stays allowed, so the tag request pick never holds one back
  issue_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ($past(tp_wait_i & issue_ok_i) & tp_wait_i & ~issue_ok_i) == '0)
  else $error("waiting tracker lost its permission to issue its lookup");

  alloc_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !adm_wr_valid_o || !undecided_q[adm_wr_trk_o])
  else $error("tracker allocated while it still holds an undecided request");

  decide_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !decide || undecided_q[decide_trk])
  else $error("decision for a tracker with no undecided request");

  // every answer on the control and line-buffer channels belongs to a request still waiting
  logic [WaitW-1:0] waiting_q[2**KeyW];
  logic [KeyW-1:0] req_key;
  logic [KeyW-1:0] crsp_key;
  logic [KeyW-1:0] lrsp_key;
  logic req_add;
  logic crsp_answer;
  logic lrsp_answer;
  logic crsp_same;
  logic lrsp_same;
  logic both_same;
  assign req_key = {req_i.port, req_i.src, req_i.txn};
  assign crsp_key = {crsp_o.port, crsp_o.src, crsp_o.txn};
  assign lrsp_key = {lrsp_req_o.port, lrsp_req_o.src, lrsp_req_o.txn};
  assign req_add = req_valid_i && (req_i.op != OpRelease);
  assign crsp_answer = crsp_valid_o && crsp_ready_i && (crsp_o.kind != RspGrant);
  assign lrsp_answer = lrsp_req_valid_o && lrsp_req_ready_i;
  assign crsp_same = req_add && crsp_answer && (crsp_key == req_key);
  assign lrsp_same = req_add && lrsp_answer && (lrsp_key == req_key);
  assign both_same = crsp_answer && lrsp_answer && (crsp_key == lrsp_key);

  // Answers of reads served by the data array do not pass here, so a count may stay high. It
  // saturates, which only weakens the check.
  function automatic logic [WaitW-1:0] bump(logic [WaitW-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int key = 0; key < 2 ** KeyW; key++) waiting_q[key] <= '0;
    end else begin
      if (req_add) begin
        waiting_q[req_key] <= bump(waiting_q[req_key]) - WaitW'(crsp_same) - WaitW'(lrsp_same);
      end
      if (crsp_answer && !crsp_same) begin
        waiting_q[crsp_key] <= waiting_q[crsp_key] - 1'b1 - WaitW'(both_same);
      end
      if (lrsp_answer && !lrsp_same && !both_same) begin
        waiting_q[lrsp_key] <= waiting_q[lrsp_key] - 1'b1;
      end
    end
  end

  one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!crsp_answer || waiting_q[crsp_key] != '0) &&
      (!lrsp_answer || waiting_q[lrsp_key] != '0) &&
      !(crsp_answer && lrsp_answer && crsp_key == lrsp_key && waiting_q[crsp_key] < 2))
  else $error("answer for a request that is not waiting for one");

  // reservations: grants handed out less resends admitted on them and expiries
  logic [31:0] rsv_q;
  logic grant_take;
  logic resend_admit;
  assign grant_take   = crsp_valid_o && crsp_ready_i && (crsp_o.kind == RspGrant);
  assign resend_admit = adm_wr_valid_o && req_i.admit == AdmitReserved;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_q <= '0;
    end else begin
      rsv_q <= rsv_q + 32'(grant_take) - 32'(resend_admit) - 32'(rsv_timeout_o);
    end
  end

  rsv_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(resend_admit) + 32'(rsv_timeout_o) <= rsv_q + 32'(grant_take))
  else $error("reservation used or expired more often than granted");

  // registered tracker counts against the entries they count
  logic [TrkW:0] free_pop;
  logic [NumPorts-1:0][TrkW:0] port_pop;

  // a grant is written into the reservation table a cycle after it is counted
  logic [NumTrk-1:0] reserved;
  logic [NumTrk-1:0][PortW+SrcW-1:0] rsv_src;

  always_comb begin
    free_pop = '0;
    port_pop = '0;
    for (int n = 0; n < NumTrk; n++) begin
      reserved[n] = trk_reserved_i[n];
      rsv_src[n] = trk_rsv_src_i[n];
      if (rsv_grant_i && rsv_grant_trk_i == trk_id_t'(n)) begin
        reserved[n] = 1'b1;
        rsv_src[n] = rsv_grant_src_i;
      end
      free_pop = free_pop + (TrkW + 1)'(!trk_active_i[n] && !reserved[n]);
      for (int p = 0; p < NumPorts; p++) begin
        port_pop[p] = port_pop[p] + (TrkW + 1)'(trk_active_i[n] && trk_port_i[n] == PortW'(p)) +
            (TrkW + 1)'(reserved[n] && rsv_src[n][PortW+SrcW-1-:PortW] == PortW'(p));
      end
    end
  end

  free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_i == free_pop)
  else $error("free tracker count differs from the trackers neither live nor reserved");

  port_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) port_count_i == port_pop)
  else $error("port tracker count differs from the port's live and reserved trackers");

  logic [NumTrk-1:0] hung;
  always_comb begin
    for (int n = 0; n < NumTrk; n++) hung[n] = (age_q[n] >= AgeW'(HangCycles));
  end

  answer_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hung == '0)
  else $error("tracker undecided for too long");

endmodule
