module dorl_ecc_tb
  import dorl_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     valid_i,
    input  logic        [              WordBits-1:0] data_i,
    input  logic        [              CodeBits-1:0] error_i,
    input  logic        [                      31:0] meta_i,
    output logic        [              CodeBits-1:0] enc_code_o,
    output logic                                     syn_valid_o,
    output logic        [                      31:0] syn_meta_o,
    output ecc_syn_t                                 syn_o,
    output logic                                     syn_zero_o,
    output logic                                     valid_o,
    output logic        [              CodeBits-1:0] code_o,
    output ecc_status_e                              status_o,
    output logic        [                      31:0] meta_o,
    input  logic        [             TagEntryW-1:0] tag_data_i,
    input  logic        [     TagEntryW+TagEccW-1:0] tag_error_i,
    output logic        [               TagEccW-1:0] tag_check_o,
    output logic        [             TagEntryW-1:0] tag_data_o,
    output logic        [               TagEccW-1:0] tag_fixed_check_o,
    output logic                                     tag_err_o,
    output logic                                     tag_ue_o,
    output logic        [                      31:0] tag_entry_bits_o,
    output logic        [dorl_ecc_tbl_pkg::GfBits:0] gf_poly_o
);

  // encode and inject
  logic valid_q;
  logic [31:0] meta_q;
  logic [CodeBits-1:0] code_q;

  dorl_ecc_enc u_enc (
      .data_i(data_i),
      .code_o(enc_code_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      meta_q  <= '0;
    end else begin
      valid_q <= valid_i;
      meta_q  <= meta_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      code_q <= enc_code_o ^ error_i;
    end
  end

  // syndrome
  ecc_syn_t syn;
  logic zero;
  logic [CodeBits-1:0] syn_code_q;

  dorl_ecc_syn u_syn (
      .code_i(code_q),
      .syn_o (syn),
      .zero_o(zero)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syn_valid_o <= 1'b0;
      syn_meta_o  <= '0;
    end else begin
      syn_valid_o <= valid_q;
      syn_meta_o  <= meta_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      syn_o      <= syn;
      syn_zero_o <= zero;
      syn_code_q <= code_q;
    end
  end

  // corrector
  dorl_ecc_cor #(
      .MetaWidth(32)
  ) u_cor (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (syn_valid_o),
      .code_i  (syn_code_q),
      .syn_i   (syn_o),
      .meta_i  (syn_meta_o),
      .valid_o (valid_o),
      .code_o  (code_o),
      .status_o(status_o),
      .meta_o  (meta_o),
      .code_next_o(),
      .status_next_o()
  );

  // tag entry code
  logic [TagEccW-1:0] tag_check;
  logic [TagEntryW+TagEccW-1:0] tag_received;

  dorl_secded_enc #(
      .DataWidth(TagEntryW)
  ) u_tag_enc (
      .data_i (tag_data_i),
      .check_o(tag_check)
  );

  assign tag_check_o  = tag_check;
  assign tag_received = {tag_check, tag_data_i} ^ tag_error_i;

  dorl_secded_dec #(
      .DataWidth(TagEntryW)
  ) u_tag_dec (
      .data_i (tag_received[TagEntryW-1:0]),
      .check_i(tag_received[TagEntryW+:TagEccW]),
      .data_o (tag_data_o),
      .check_o(tag_fixed_check_o),
      .err_o  (tag_err_o),
      .ue_o   (tag_ue_o)
  );

  // constants checked against the reference
  assign tag_entry_bits_o = TagEntryW;
  assign gf_poly_o = dorl_ecc_tbl_pkg::GfPoly;

endmodule
