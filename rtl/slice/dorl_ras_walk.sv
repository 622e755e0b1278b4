`include "dorl_assert.svh"

module dorl_ras_walk
  import dorl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [SliceW-1:0] slice_id_i,
    input logic scrub_en_i,
    input logic [31:0] scrub_interval_i,
    input logic init_done_i,

    input logic maint_start_i,
    input maint_cmd_t maint_cmd_i,
    input logic maint_wr_busy_i,
    input logic maint_wr_err_i,
    output logic maint_done_o,
    output logic maint_err_o,

    input logic retire_valid_i,
    input logic [SetW-1:0] retire_set_i,
    input logic [WayW-1:0] retire_way_i,
    output logic retire_ready_o,

    output logic step_valid_o,
    output sop_step_t step_o,
    input logic step_ready_i,
    input logic step_done_valid_i,
    input sop_step_t step_done_i,

    output logic [SetW-1:0] scrub_pos_o,
    output logic scrub_pass_o
);

  localparam int unsigned OutstandingW = SopW + 2;
  localparam logic [SetW-1:0] LastSet = SetW'(NumSets - 1);

  logic step_load;
  logic step_empty_q;
  logic scrub_req;
  logic maint_req;
  logic retire_gnt;
  logic maint_gnt;
  logic scrub_gnt;
  sop_step_t maint_step;

  // scrub walker
  logic scrub_busy_q;
  logic scrub_due_q;
  logic [31:0] scrub_wait_q;
  logic [SetW-1:0] scrub_pos_q;
  logic scrub_pass_q;
  logic scrub_done;

  // maintenance sweeper
  logic maint_active_q;
  logic sweep_q;
  logic single_q;
  logic [SetW-1:0] sweep_set_q;
  logic [OutstandingW-1:0] outstanding_q;
  logic maint_step_done;
  logic drained_q;
  logic maint_done_q;
  logic maint_err_q;

  // Step register, retirement first so a location is cleaned soon after its count is reached. The
  // load enables use an empty flag kept beside the valid flag, so that the port flop drives only
  // the port. It is kept inverted so that synthesis does not merge the two.
  assign step_load = step_empty_q || step_ready_i;
  assign retire_gnt = step_load && retire_valid_i;
  assign maint_gnt = step_load && !retire_valid_i && maint_req;
  assign scrub_gnt = step_load && !retire_valid_i && !maint_req && scrub_req;
  assign retire_ready_o = retire_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_valid_o <= 1'b0;
      step_empty_q <= 1'b1;
      step_o <= '0;
    end else if (step_load) begin
      step_valid_o <= retire_valid_i || maint_req || scrub_req;
      step_empty_q <= !(retire_valid_i || maint_req || scrub_req);
      if (retire_valid_i) begin
        step_o <= '{kind: StepRetire, set: retire_set_i, way: retire_way_i};
      end else if (maint_req) begin
        step_o <= maint_step;
      end else begin
        step_o <= '{kind: StepScrub, set: scrub_pos_q, way: '0};
      end
    end
  end

  // scrub walker, one step at a time
  assign scrub_req  = scrub_en_i && init_done_i && scrub_due_q && !scrub_busy_q;
  assign scrub_done = step_done_valid_i && (step_done_i.kind == StepScrub);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_busy_q <= 1'b0;
      scrub_due_q  <= 1'b0;
      scrub_wait_q <= '0;
      scrub_pos_q  <= '0;
      scrub_pass_q <= 1'b0;
    end else begin
      scrub_pass_q <= 1'b0;
      if (scrub_gnt) begin
        scrub_busy_q <= 1'b1;
      end

      if (scrub_done) begin
        scrub_busy_q <= 1'b0;
        scrub_due_q  <= 1'b0;
        scrub_wait_q <= '0;
        scrub_pos_q  <= (scrub_pos_q == LastSet) ? '0 : scrub_pos_q + 1'b1;
        scrub_pass_q <= scrub_pos_q == LastSet;
      end else if (!scrub_due_q) begin
        scrub_wait_q <= scrub_wait_q + 1'b1;
        scrub_due_q  <= scrub_wait_q >= scrub_interval_i;
      end
    end
  end

  assign scrub_pos_o = scrub_pos_q;
  assign scrub_pass_o = scrub_pass_q;

  // maintenance sweeper
  assign maint_req = sweep_q || single_q;
  assign maint_step = '{
          kind: StepMaint,
          set: sweep_q ? sweep_set_q : maint_cmd_i.set,
          way: sweep_q ? '0 : maint_cmd_i.way
      };
  assign maint_step_done = step_done_valid_i && (step_done_i.kind == StepMaint);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_active_q <= 1'b0;
      sweep_q <= 1'b0;
      single_q <= 1'b0;
      sweep_set_q <= '0;
      outstanding_q <= '0;
      drained_q <= 1'b0;
      maint_done_q <= 1'b0;
      maint_err_q <= 1'b0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingW'(maint_gnt) - OutstandingW'(maint_step_done);
      if (maint_gnt && sweep_q) begin
        sweep_set_q <= sweep_set_q + 1'b1;
        sweep_q <= sweep_set_q != LastSet;
      end
      if (maint_gnt && !sweep_q) begin
        single_q <= 1'b0;
      end

      // done waits a cycle after the last step so a victim write of that step shows as busy
      drained_q <= maint_active_q && !maint_req && (outstanding_q == '0) && !maint_gnt;
      if (drained_q && !maint_wr_busy_i) begin
        maint_active_q <= 1'b0;
        maint_done_q <= 1'b1;
        drained_q <= 1'b0;
      end

      if (maint_active_q && maint_wr_err_i) begin
        maint_err_q <= 1'b1;
      end

      if (maint_start_i) begin
        maint_active_q <= 1'b1;
        sweep_q <= maint_cmd_i.scope != ScopeSetWay;
        single_q <= (maint_cmd_i.scope == ScopeSetWay) && (maint_cmd_i.slice == slice_id_i);
        sweep_set_q <= '0;
        drained_q <= 1'b0;
        maint_done_q <= 1'b0;
        maint_err_q <= 1'b0;
      end
    end
  end

  assign maint_done_o = maint_done_q;
  assign maint_err_o  = maint_err_q;

  logic unused_fields;
  assign unused_fields = ^{
      maint_cmd_i.op, maint_cmd_i.first, maint_cmd_i.last, maint_cmd_i.part, step_done_i.way
  };

  `DORL_ASSERT(step_stable, step_valid_o && !step_ready_i |=> step_valid_o && $stable(step_o))
  `DORL_ASSERT(step_empty_flag, step_empty_q == !step_valid_o)
  `DORL_ASSERT(start_when_idle, maint_start_i |-> !maint_active_q && outstanding_q == '0)
  `DORL_ASSERT(start_after_init, maint_start_i |-> init_done_i)
  `DORL_ASSERT(maint_done_counted, maint_step_done |-> outstanding_q != '0 || maint_gnt)
  `DORL_ASSERT(maint_outstanding_bound, 32'(outstanding_q) <= NumSop + 2)
  `DORL_ASSERT(scrub_done_counted, scrub_done |-> scrub_busy_q)
  `DORL_ASSERT(scrub_done_set, scrub_done |-> step_done_i.set == scrub_pos_q)
  `DORL_ASSERT(maint_steps_idle, !maint_active_q |-> !maint_req)
  `DORL_ASSERT(done_not_active, maint_done_q |-> !maint_active_q)
  `DORL_ASSERT_KNOWN(step_valid_known, step_valid_o)
  `DORL_ASSERT_KNOWN(maint_done_known, maint_done_o)

endmodule
