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
    input logic grant_gen_i,

    output logic [NumPorts-1:0][RoomW-1:0] room_o,

    output logic [NumPorts-1:0] ctrl_valid_o,
    output line_rsp_t [NumPorts-1:0] ctrl_o,
    input logic [NumPorts-1:0] ctrl_pop_i
);

  localparam int unsigned CtrlPtrW = $clog2(CtrlDepth);

  typedef struct packed {
    rsp_kind_e kind;
    rsp_status_e status;
    logic [SrcW-1:0] src;
    logic [TxnW-1:0] txn;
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
  ctrl_entry_t refuse_entry;
  ctrl_entry_t grant_entry;

  assign refuse_entry = '{
          kind: refuse_retry_i ? RspRetry : RspComp,
          status: refuse_retry_i ? StsOk : StsRefused,
          src: req_src_i,
          txn: req_txn_i
      };

  // A grant carries its tracker number in the txn field as far as the response queue, which
  // arms the reservation when the grant leaves the slice and sends only the generation bit.
  assign grant_entry = '{
          kind: RspGrant,
          status: StsOk,
          src: grant_src_i,
          txn: {grant_gen_i, (TxnW - 1)'(grant_trk_i)}
      };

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

  // The head registers hold inverted values, so each flop output reaches the port without an
  // inverter.
  ctrl_entry_t [NumPorts-1:0] head_d;
  ctrl_entry_t [NumPorts-1:0] head_out_n_q;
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
        head_d[p] = ~head_out_n_q[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_head_q <= '0;
      ctrl_count_q <= '0;
      head_valid_n_q <= '1;
      head_out_n_q <= '1;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        ctrl_head_q[p] <= head_next[p];
        ctrl_count_q[p] <= count_d[p];
        head_valid_n_q[p] <= (count_d[p] == '0);
        head_out_n_q[p] <= ~head_d[p];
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
    `DORL_ASSERT(ctrl_head_matches,
                 !head_valid_n_q[p] |-> ~head_out_n_q[p] == ctrl_q[p][ctrl_head_q[p]])
  end

  `DORL_ASSERT(grant_pop_onehot, $onehot0(ctrl_pop_i))

endmodule
