`include "dorl_assert.svh"

module dorl_cfg_link
  import dorl_pkg::*;
#(
    parameter int unsigned NumLinkCauses = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumPorts-1:0][NumLinkCauses-1:0] link_err_i,
    input logic [NumPorts-1:0] refused_i,
    input logic [NumPorts-1:0][SliceW-1:0] refused_slice_i,
    input logic [NumSlices-1:0] slice_link_i,

    input logic [31:0] wdata_i,
    input logic count_we_i,
    input logic log_we_i,
    output logic [31:0] count_rdata_o,
    output logic [31:0] log_rdata_o,
    output logic event_o
);

  localparam int unsigned CauseW = 3;
  localparam int unsigned CauseSlice = 4;
  localparam int unsigned TimeoutBase = NumPorts * NumLinkCauses;
  localparam int unsigned RefusedBase = TimeoutBase + NumSlices;
  localparam int unsigned NumLinkEvents = RefusedBase + NumPorts;
  localparam int unsigned LinkEventW = $clog2(NumLinkEvents + 1);

  if (NumLinkCauses > CauseSlice) begin : gen_cause_check
    $error("ingress link error causes overlap the slice cause");
  end

  // log fields
  localparam int unsigned LogValidBit = 0;
  localparam int unsigned LogOverflowBit = 1;
  localparam int unsigned LogCauseLsb = 4;
  localparam int unsigned LogPortLsb = 8;
  localparam int unsigned LogSliceLsb = 12;

  typedef struct packed {
    logic valid;
    logic overflow;
    logic [CauseW-1:0] cause;
    logic [PortW-1:0] port;
    logic [2:0] slice;
  } link_log_t;

  logic [NumPorts-1:0][NumLinkCauses-1:0] link_err_q;
  logic [NumPorts-1:0] refused_q;
  logic [NumPorts-1:0][SliceW-1:0] refused_slice_q;
  logic [NumSlices-1:0] slice_link_q;
  logic [NumLinkEvents-1:0] link_events;
  logic [LinkEventW-1:0] link_event_count;
  link_log_t first_event;
  link_log_t link_log_q;
  link_log_t link_log_d;
  logic [31:0] link_count_q;

  // The link events are registered before they are counted, because the population count and
  // the saturating add do not fit behind an input that arrives late in the cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_err_q <= '0;
      refused_q <= '0;
      refused_slice_q <= '0;
      slice_link_q <= '0;
    end else begin
      link_err_q <= link_err_i;
      refused_q <= refused_i;
      refused_slice_q <= refused_slice_i;
      slice_link_q <= slice_link_i;
    end
  end

  // link error events, ingress causes by port first, then slice time-outs and refused resends
  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      link_events[p*NumLinkCauses+:NumLinkCauses] = link_err_q[p];
      link_events[RefusedBase+p] = refused_q[p];
    end
    for (int s = 0; s < NumSlices; s++) begin
      link_events[TimeoutBase+s] = slice_link_q[s];
    end

    link_event_count = '0;
    for (int i = 0; i < NumLinkEvents; i++) begin
      link_event_count += LinkEventW'(link_events[i]);
    end

    first_event = '0;
    for (int i = NumLinkEvents - 1; i >= 0; i--) begin
      if (link_events[i]) begin
        first_event = '0;
        first_event.valid = 1'b1;
        if (i < TimeoutBase) begin
          first_event.cause = CauseW'(i % NumLinkCauses);
          first_event.port  = PortW'(i / NumLinkCauses);
        end else if (i < RefusedBase) begin
          first_event.cause = CauseW'(CauseSlice);
          first_event.slice = 3'(i - TimeoutBase);
        end else begin
          first_event.cause = CauseW'(CauseSlice);
          first_event.port  = PortW'(i - RefusedBase);
          first_event.slice = 3'(refused_slice_q[i-RefusedBase]);
        end
      end
    end
  end

  // the log keeps the first error after a clear, and an error arriving with
  // the clear is captured.
  always_comb begin
    link_log_d = link_log_q;
    if (log_we_i && wdata_i[LogValidBit]) begin
      link_log_d = '0;
    end
    if (link_log_d.valid) begin
      link_log_d.overflow |= (link_event_count != '0);
    end else if (first_event.valid) begin
      link_log_d = first_event;
      link_log_d.overflow = (link_event_count > LinkEventW'(1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_count_q <= '0;
      link_log_q   <= '0;
    end else begin
      link_log_q <= link_log_d;
      if (count_we_i) begin
        link_count_q <= 32'(link_event_count);
      end else if (link_count_q > ~32'(link_event_count)) begin
        link_count_q <= '1;
      end else begin
        link_count_q <= link_count_q + 32'(link_event_count);
      end
    end
  end

  assign event_o = |link_events;
  assign count_rdata_o = link_count_q;

  always_comb begin
    log_rdata_o = '0;
    log_rdata_o[LogValidBit] = link_log_q.valid;
    log_rdata_o[LogOverflowBit] = link_log_q.overflow;
    log_rdata_o[LogCauseLsb+:CauseW] = link_log_q.cause;
    log_rdata_o[LogPortLsb+:PortW] = link_log_q.port;
    log_rdata_o[LogSliceLsb+:3] = link_log_q.slice;
  end

  `DORL_ASSERT_KNOWN(count_we_known, count_we_i)
  `DORL_ASSERT_KNOWN(log_we_known, log_we_i)
  `DORL_ASSERT(log_overflow_needs_valid, link_log_q.overflow |-> link_log_q.valid)

endmodule
