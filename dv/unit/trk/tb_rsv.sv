module tb_rsv;
  import dorl_pkg::*;

  localparam int unsigned SrcIdxW = PortW + SrcW;
  localparam int Timeout = 128;
  localparam int Rounds = 400;

  logic clk_i;
  logic rst_ni;
  logic [SrcIdxW-1:0] req_source;
  logic req_gen;
  logic use_kind;
  logic grant;
  logic [SrcIdxW-1:0] grant_src;
  logic grant_gen;
  trk_id_t grant_trk;
  logic [NumTrk-1:0] grant_row;
  logic [NumPorts-1:0] arm;
  trk_id_t [NumPorts-1:0] arm_trk;
  logic [NumTrk-1:0] rsv;
  logic [NumTrk-1:0] rsv_clear;
  logic [NumTrk-1:0] rsv_hit;
  logic [NumTrk-1:0] rsv_oldest;
  logic [NumTrk-1:0][SrcIdxW-1:0] rsv_src;
  logic [NumTrk-1:0] rsv_gen;
  logic req_has_rsv;
  trk_id_t oldest;
  logic expire;
  logic [PortW-1:0] expire_port;
  logic timeout;
  logic [31:0] timeout_count;

  dorl_trk_rsv dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .timeout_i(16'(Timeout)),
      .req_source_i(req_source),
      .req_gen_i(req_gen),
      .use_i(use_kind && req_has_rsv),
      .use_kind_i(use_kind),
      .grant_i(grant),
      .grant_src_i(grant_src),
      .grant_gen_i(grant_gen),
      .grant_trk_i(grant_trk),
      .grant_row_i(grant_row),
      .arm_i(arm),
      .arm_trk_i(arm_trk),
      .rsv_o(rsv),
      .rsv_clear_o(rsv_clear),
      .rsv_hit_o(rsv_hit),
      .rsv_oldest_o(rsv_oldest),
      .rsv_src_o(rsv_src),
      .rsv_gen_o(rsv_gen),
      .req_has_rsv_o(req_has_rsv),
      .oldest_o(oldest),
      .expire_o(expire),
      .expire_port_o(expire_port),
      .timeout_o(timeout),
      .timeout_count_o(timeout_count)
  );

  int cycle;
  int errors;
  int expiries;
  int refused;
  int used;

  always #5 clk_i = ~clk_i;

  function automatic void fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  task automatic step();
    @(negedge clk_i);
    cycle++;
    grant = 1'b0;
    grant_row = '0;
    arm = '0;
    use_kind = 1'b0;
  endtask

  // One grant into tracker 0 from source 0, sent after a random delay. Its resend comes with the
  // other generation, which must find nothing, or with its own before the time-out, or never, in
  // which case the reservation must expire within the window of the interface specification.
  task automatic round(int gen, int delay, int kind);
    int sent;
    int seen;
    step();
    grant = 1'b1;
    grant_src = '0;
    grant_gen = gen[0];
    grant_trk = '0;
    grant_row = NumTrk'(1);
    repeat (delay) step();
    arm[0] = 1'b1;
    arm_trk[0] = '0;
    sent = cycle - 1;

    // a resend of the other generation finds no reservation
    repeat (3) step();
    req_source = '0;
    req_gen = !gen[0];
    use_kind = 1'b1;
    #1;
    if (req_has_rsv) begin
      fail("resend of the other generation found a reservation");
    end
    refused++;

    if (kind == 0) begin
      step();
      req_gen = gen[0];
      use_kind = 1'b1;
      #1;
      if (!req_has_rsv) begin
        fail("resend of its own generation found no reservation");
      end
      used++;
      step();
      return;
    end

    seen = -1;
    while (cycle - sent <= Timeout + 48 + 2 && seen < 0) begin
      step();
      #1;
      if (expire) begin
        seen = cycle;
      end
    end
    if (seen < 0) begin
      fail($sformatf("reservation sent in cycle %0d never expired", sent));
    end else if (seen - sent < Timeout + 1 || seen - sent > Timeout + 48) begin
      fail($sformatf("reservation sent in cycle %0d expired after %0d cycles", sent, seen - sent));
    end
    expiries++;
    repeat ($urandom_range(0, 3)) step();
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    clk_i = 0;
    rst_ni = 0;
    cycle = 0;
    req_source = '0;
    req_gen = 1'b0;
    use_kind = 1'b0;
    grant = 1'b0;
    grant_src = '0;
    grant_gen = 1'b0;
    grant_trk = '0;
    grant_row = '0;
    arm = '0;
    arm_trk = '0;
    #23;
    rst_ni = 1;
    for (int r = 0; r < Rounds; r++) begin
      round(r % 2, $urandom_range(2, 9), $urandom_range(0, 2) == 0 ? 0 : 1);
    end
    if (expiries < Rounds / 2 || used == 0) begin
      fail($sformatf("%0d expiries and %0d uses in %0d rounds", expiries, used, Rounds));
    end
    $display("rsv seed %0d: %0d trackers, %0d expiries, %0d uses, %0d refusals, %0d errors", seed,
             NumTrk, expiries, used, refused, errors);
    if (errors == 0) begin
      $display("PASS rsv");
    end else begin
      $display("FAIL rsv");
    end
    $finish;
  end

endmodule
