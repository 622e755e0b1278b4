`include "dorl_assert.svh"

module dorl_trk_ctrlq
  import dorl_pkg::*;
#(
    parameter int unsigned CtrlDepth = 4,
    localparam int unsigned CtrlCntW = $clog2(CtrlDepth + 1),
    localparam int unsigned RoomW = CtrlCntW + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,

    input logic [NumPorts-1:0] refuse_push_i,
    input logic refuse_retry_i,
    input logic [SrcW-1:0] req_src_i,
    input logic [TxnW-1:0] req_txn_i,

    input logic [NumPorts-1:0] grant_push_i,
    input logic [SrcW-1:0] grant_src_i,
    input trk_id_t grant_trk_i,

    output logic [NumPorts-1:0][RoomW-1:0] room_o,
    output logic arm_o,
    output trk_id_t arm_trk_o,

    output logic [NumPorts-1:0] ctrl_valid_o,
    output line_rsp_t [NumPorts-1:0] ctrl_o,
    input logic [NumPorts-1:0] ctrl_pop_i,

    input logic crsp_valid_i,
    input rsp_kind_e crsp_kind_i,
    input logic crsp_ready_i
);

  localparam int unsigned CtrlPtrW = $clog2(CtrlDepth);

  typedef struct packed {
    rsp_kind_e kind;
    rsp_status_e status;
    logic [SrcW-1:0] src;
    logic [TxnW-1:0] txn;
    trk_id_t trk;
  } ctrl_entry_t;

  ctrl_entry_t [NumPorts-1:0][CtrlDepth-1:0] ctrl_q;
  logic [NumPorts-1:0][CtrlPtrW-1:0] ctrl_head_q;
  logic [NumPorts-1:0][CtrlCntW-1:0] ctrl_count_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      room_o[p] = RoomW'(CtrlDepth) - RoomW'(ctrl_count_q[p]);
    end
  end

  // The head of each queue is kept in its own register, so the control response channel reads
  // flops only. It is loaded from the entry behind the head or from this cycle's push.
  ctrl_entry_t [NumPorts-1:0] head_q;
  ctrl_entry_t refuse_entry;
  ctrl_entry_t grant_entry;

  assign refuse_entry = '{
          kind: refuse_retry_i ? RspRetry : RspComp,
          status: refuse_retry_i ? StsOk : StsRefused,
          src: req_src_i,
          txn: req_txn_i,
          trk: '0
      };
  assign grant_entry = '{
          kind: RspGrant,
          status: StsOk,
          src: grant_src_i,
          txn: '0,
          trk: grant_trk_i
      };

  // A grant arms its reservation only when the response output hands it on, because the
  // output register can hold it for many cycles. The output holds one response at a time, so
  // one register carries the number of a grant between the control queue and the take.
  logic grant_pop;
  trk_id_t grant_pop_trk;
  logic grant_taken;
  logic sent_q;
  trk_id_t sent_trk_q;

  always_comb begin
    grant_pop = 1'b0;
    grant_pop_trk = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (ctrl_pop_i[p] && head_q[p].kind == RspGrant) begin
        grant_pop = 1'b1;
        grant_pop_trk = head_q[p].trk;
      end
    end
  end

  assign grant_taken = crsp_valid_i && crsp_ready_i && crsp_kind_i == RspGrant;
  assign arm_o = grant_taken;
  assign arm_trk_o = sent_q ? sent_trk_q : grant_pop_trk;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= 1'b0;
      sent_trk_q <= '0;
    end else begin
      if (grant_pop && (sent_q || !grant_taken)) begin
        sent_q <= 1'b1;
        sent_trk_q <= grant_pop_trk;
      end else if (grant_taken) begin
        sent_q <= 1'b0;
      end
    end
  end

  // the refusal is written ahead of a grant in the same cycle
  logic [NumPorts-1:0][CtrlCntW-1:0] count_d;
  logic [NumPorts-1:0][CtrlCntW-1:0] kept;
  logic [NumPorts-1:0][CtrlPtrW-1:0] head_next;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      count_d[p] = ctrl_count_q[p] + CtrlCntW'(refuse_push_i[p]) + CtrlCntW'(grant_push_i[p]) -
          CtrlCntW'(ctrl_pop_i[p]);
      kept[p] = ctrl_count_q[p] - CtrlCntW'(ctrl_pop_i[p]);
      head_next[p] = CtrlPtrW'(ctrl_head_q[p] + CtrlPtrW'(ctrl_pop_i[p]));
    end
  end

  // The channel is driven from inverted copies of the head registers, so each flop output
  // reaches the port without an inverter.
  localparam int unsigned OutW = $bits(rsp_kind_e) + $bits(rsp_status_e) + SrcW + TxnW;

  ctrl_entry_t [NumPorts-1:0] head_d;
  logic [NumPorts-1:0][OutW-1:0] head_out_n_q;
  logic [NumPorts-1:0] head_valid_n_q;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      if (kept[p] != '0) begin
        head_d[p] = ctrl_q[p][head_next[p]];
      end else if (refuse_push_i[p]) begin
        head_d[p] = refuse_entry;
      end else if (grant_push_i[p]) begin
        head_d[p] = grant_entry;
      end else begin
        head_d[p] = head_q[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_head_q <= '0;
      ctrl_count_q <= '0;
      head_valid_n_q <= '1;
      head_q <= '0;
      head_out_n_q <= '1;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        ctrl_head_q[p] <= head_next[p];
        ctrl_count_q[p] <= count_d[p];
        head_valid_n_q[p] <= (count_d[p] == '0);
        head_q[p] <= head_d[p];
        head_out_n_q[p] <= ~{head_d[p].kind, head_d[p].status, head_d[p].src, head_d[p].txn};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < NumPorts; p++) begin
      if (refuse_push_i[p]) begin
        ctrl_q[p][CtrlPtrW'(ctrl_head_q[p]+ctrl_count_q[p])] <= refuse_entry;
      end
      if (grant_push_i[p]) begin
        ctrl_q[p][CtrlPtrW'(ctrl_head_q[p]+ctrl_count_q[p]+CtrlCntW'(refuse_push_i[p]))] <=
            grant_entry;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      ctrl_valid_o[p] = !head_valid_n_q[p];
      ctrl_o[p] = '0;
      {ctrl_o[p].kind, ctrl_o[p].status, ctrl_o[p].src, ctrl_o[p].txn} = ~head_out_n_q[p];
      ctrl_o[p].port = PortW'(p);
      ctrl_o[p].slice = slice_id_i;
    end
  end

  // checks
  for (genvar p = 0; p < NumPorts; p++) begin : g_ctrl_chk
    `DORL_ASSERT(ctrl_no_overflow,
                 ctrl_count_q[p] + CtrlCntW'(refuse_push_i[p]) +
                                   CtrlCntW'(grant_push_i[p]) <= CtrlCntW'(CtrlDepth) +
                                   CtrlCntW'(ctrl_pop_i[p]))
    `DORL_ASSERT(ctrl_pop_valid, ctrl_pop_i[p] |-> ctrl_valid_o[p])
    `DORL_ASSERT(ctrl_head_matches, !head_valid_n_q[p] |-> head_q[p] == ctrl_q[p][ctrl_head_q[p]])
  end

  `DORL_ASSERT(grant_pop_onehot, $onehot0(ctrl_pop_i))
  `DORL_ASSERT(grant_taken_known, grant_taken |-> sent_q || grant_pop)
  `DORL_ASSERT(one_grant_sent, grant_pop && sent_q |-> grant_taken)

endmodule
