`include "dorl_assert.svh"

module dorl_ecc_cor
  import dorl_pkg::*;
#(
    parameter int unsigned MetaWidth = 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  logic        [ CodeBits-1:0] code_i,
    input  ecc_syn_t                    syn_i,
    input  logic        [MetaWidth-1:0] meta_i,
    output logic                        valid_o,
    output logic        [ CodeBits-1:0] code_o,
    output ecc_status_e                 status_o,
    output logic        [MetaWidth-1:0] meta_o,
    output logic        [ CodeBits-1:0] code_next_o,
    output ecc_status_e                 status_next_o
);

  localparam int unsigned GfBits = dorl_ecc_tbl_pkg::GfBits;
  localparam int unsigned BchBits = dorl_ecc_tbl_pkg::BchBits;
  localparam int unsigned RootSliceBits = 3;
  localparam int unsigned RootSlices = GfBits / RootSliceBits;
  localparam int unsigned GroupBits = 16;
  localparam int unsigned Groups = (BchBits + GroupBits - 1) / GroupBits;

  typedef logic [GfBits-1:0] gf_t;

  // shape of the error locator
  typedef enum logic [2:0] {
    LocNone,
    LocParity,
    LocOne,
    LocTwo,
    LocBad
  } locator_e;

  if (EccCorLatency != 4) begin : g_latency_check
    $error("dorl_ecc_cor is built as four stages");
  end

  if (RootSlices * RootSliceBits != GfBits) begin : g_slice_check
    $error("root slices do not cover the field");
  end

  if (BchBits + 1 != CodeBits) begin : g_width_check
    $error("code tables do not match CodeBits");
  end

  function automatic gf_t gf_mul(gf_t a, gf_t b);
    logic [2*GfBits-2:0] product;
    product = '0;
    for (int i = 0; i < GfBits; i++) begin
      product ^= (2 * GfBits - 1)'(a & {GfBits{b[i]}}) << i;
    end
    for (int i = 2 * GfBits - 2; i >= GfBits; i--) begin
      product ^= (2 * GfBits - 1)'(dorl_ecc_tbl_pkg::GfPoly & {(GfBits + 1) {product[i]}})
          << (i - GfBits);
    end
    return product[GfBits-1:0];
  endfunction

  logic [EccCorLatency-1:0] valid_q;
  logic [MetaWidth-1:0] meta_q[EccCorLatency];
  logic [CodeBits-1:0] code_q[EccCorLatency-1];

  // stage 1: inverse and cube of s1
  gf_t s1_inverse;
  gf_t numerator;
  gf_t s1_q;
  gf_t s1_inverse_q;
  gf_t numerator_q;
  logic parity_q1;

  assign s1_inverse = dorl_ecc_tbl_pkg::GfInverse[syn_i.s1];
  assign numerator  = syn_i.s3 ^ gf_mul(gf_mul(syn_i.s1, syn_i.s1), syn_i.s1);

  always_ff @(posedge clk_i) begin
    s1_q         <= syn_i.s1;
    s1_inverse_q <= s1_inverse;
    numerator_q  <= numerator;
    parity_q1    <= syn_i.parity;
    code_q[0]    <= code_i;
  end

  // stage 2: sigma2, locator shape and the quadratic's right side
  gf_t sigma2;
  gf_t quad;
  locator_e locator_d;
  gf_t sigma1_q;
  gf_t quad_q;
  locator_e locator_q2;
  logic parity_q2;

  assign sigma2 = gf_mul(numerator_q, s1_inverse_q);
  assign quad   = gf_mul(sigma2, gf_mul(s1_inverse_q, s1_inverse_q));

  always_comb begin
    if (s1_q != '0) begin
      locator_d = (sigma2 == '0) ? LocOne : LocTwo;
    end else if (numerator_q != '0) begin
      locator_d = LocBad;
    end else begin
      locator_d = parity_q1 ? LocParity : LocNone;
    end
  end

  always_ff @(posedge clk_i) begin
    sigma1_q  <= s1_q;
    quad_q    <= quad;
    parity_q2 <= parity_q1;
    code_q[1] <= code_q[0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locator_q2 <= LocNone;
    end else if (valid_q[0]) begin
      locator_q2 <= locator_d;
    end
  end

  // stage 3: roots and positions
  // The roots of x^2 + sigma1 x + sigma2 are sigma1 y and sigma1 y + sigma1, where y solves
  // y^2 + y = sigma2 / sigma1^2. That equation is linear over GF(2), so y comes from a constant
  // matrix, and it has roots only if its right side has zero trace. A single error gives y = 0, so
  // the second root is sigma1 itself.
  gf_t solution;
  logic solvable;
  gf_t root[2];
  logic [2**RootSliceBits-1:0] root_slice[2][RootSlices];
  logic [Groups*GroupBits-1:0] hits;
  logic [BchBits-1:0] hits_q;
  logic [Groups-1:0] group_any_q;
  logic [Groups-1:0] group_odd_q;
  locator_e locator_q3;
  logic parity_q3;

  always_comb begin
    for (int unsigned row = 0; row < GfBits; row++) begin
      solution[row] = ^(quad_q & dorl_ecc_tbl_pkg::SolveRows[row]);
    end
  end

  assign solvable = !(^(quad_q & dorl_ecc_tbl_pkg::TraceMask));
  assign root[0]  = gf_mul(sigma1_q, solution);
  assign root[1]  = root[0] ^ sigma1_q;

  // each position compares its root in three slices of three bits
  always_comb begin
    for (int unsigned r = 0; r < 2; r++) begin
      for (int unsigned slice = 0; slice < RootSlices; slice++) begin
        for (int unsigned value = 0; value < 2 ** RootSliceBits; value++) begin
          root_slice[r][slice][value] =
              (root[r][RootSliceBits*slice+:RootSliceBits] == RootSliceBits'(value));
        end
      end
    end
  end

  always_comb begin
    hits = '0;
    for (int unsigned pos = 0; pos < BchBits; pos++) begin
      gf_t target;
      logic [1:0] match;
      target = dorl_ecc_tbl_pkg::PositionRoot[pos];
      for (int unsigned r = 0; r < 2; r++) begin
        match[r] = 1'b1;
        for (int unsigned slice = 0; slice < RootSlices; slice++) begin
          match[r] &= root_slice[r][slice][target[RootSliceBits*slice+:RootSliceBits]];
        end
      end
      hits[pos] = solvable && (|match);
    end
  end

  always_ff @(posedge clk_i) begin
    hits_q    <= hits[BchBits-1:0];
    parity_q3 <= parity_q2;
    code_q[2] <= code_q[1];
    for (int unsigned group = 0; group < Groups; group++) begin
      group_any_q[group] <= |hits[GroupBits*group+:GroupBits];
      group_odd_q[group] <= ^hits[GroupBits*group+:GroupBits];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      locator_q3 <= LocNone;
    end else if (valid_q[1]) begin
      locator_q3 <= locator_q2;
    end
  end

  // stage 4: classify and flip
  // A quadratic has at most two roots, so the parity of the hits tells one root from two.
  logic hit_any;
  logic hit_odd;
  logic flip_bch;
  logic flip_parity;
  ecc_status_e status_d;

  assign hit_any = |group_any_q;
  assign hit_odd = ^group_odd_q;

  always_comb begin
    flip_bch = 1'b0;
    flip_parity = 1'b0;
    status_d = EccUncorrectable;
    unique case (locator_q3)
      LocNone: begin
        status_d = EccClean;
      end
      LocParity: begin
        flip_parity = 1'b1;
        status_d = EccCorrected;
      end
      LocOne: begin
        if (hit_odd) begin
          flip_bch = 1'b1;
          flip_parity = !parity_q3;
          status_d = EccCorrected;
        end
      end
      LocTwo: begin
        if (hit_any && !hit_odd && !parity_q3) begin
          flip_bch = 1'b1;
          status_d = EccCorrected;
        end
      end
      default: begin
        status_d = EccUncorrectable;
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    code_o <= code_q[2] ^ {flip_parity, hits_q & {BchBits{flip_bch}}};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_o <= EccClean;
    end else if (valid_q[2]) begin
      status_o <= status_d;
    end
  end

  // valid and meta
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      for (int unsigned stage = 0; stage < EccCorLatency; stage++) begin
        meta_q[stage] <= '0;
      end
    end else begin
      valid_q   <= {valid_q[EccCorLatency-2:0], valid_i};
      meta_q[0] <= meta_i;
      for (int unsigned stage = 1; stage < EccCorLatency; stage++) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  assign valid_o = valid_q[EccCorLatency-1];
  assign meta_o = meta_q[EccCorLatency-1];

  // next values of the output registers, for a user that keeps a copy of its own
  assign code_next_o = code_q[2] ^ {flip_parity, hits_q & {BchBits{flip_bch}}};
  assign status_next_o = status_d;

  // assertions
  `DORL_ASSERT_KNOWN(ValidInKnown, valid_i)
  `DORL_ASSERT(InputKnown, valid_i |-> !$isunknown({code_i, syn_i, meta_i}))
  `DORL_ASSERT(OutputAfterLatency, valid_i |-> ##EccCorLatency valid_o)
  `DORL_ASSERT(OutputHasInput, valid_o |-> $past(valid_i, EccCorLatency))
  `DORL_ASSERT_KNOWN(ValidOutKnown, valid_o)
  `DORL_ASSERT(OutputKnown, valid_o |-> !$isunknown({code_o, status_o, meta_o}))
  `DORL_ASSERT(AtMostTwoRoots, valid_q[2] |-> $countones(hits_q) <= 2)
  `DORL_ASSERT(CleanHasNoHits, valid_q[2] && locator_q3 == LocNone |-> hits_q == '0)

endmodule
