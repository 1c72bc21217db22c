// ============================================================================
// rdq_aln_spec.v : NaN and infinity results for add and subtract
// ============================================================================
module rdq_aln_spec (
    dec_e2,
    sub_op_e2,
    op0_sign_e2,
    op0_class_e2,
    op1_sign_e2,
    op1_class_e2,
    spec_e2,
    spec_class_e2,
    spec_sign_e2,
    spec_nan_e2,
    spec_nan_op1_e2,
    spec_invalid_e2
);
  `include "rdq_defs.vh"

  localparam integer ALN_CLS_W = 3;

  input wire dec_e2;
  input wire sub_op_e2;
  input wire op0_sign_e2;
  input wire [ALN_CLS_W-1:0] op0_class_e2;
  input wire op1_sign_e2;
  input wire [ALN_CLS_W-1:0] op1_class_e2;
  output wire spec_e2;
  output wire [ALN_CLS_W-1:0] spec_class_e2;
  output reg spec_sign_e2;
  output wire spec_nan_e2;
  output wire spec_nan_op1_e2;
  output wire spec_invalid_e2;

  // ---------------------------------------------------------------------------
  // Operand classes
  // ---------------------------------------------------------------------------
  wire aln_snan0_e2 = (op0_class_e2 == RDQ_CL_SNAN);
  wire aln_snan1_e2 = (op1_class_e2 == RDQ_CL_SNAN);
  wire aln_nan0_e2 = aln_snan0_e2 | (op0_class_e2 == RDQ_CL_QNAN);
  wire aln_nan1_e2 = aln_snan1_e2 | (op1_class_e2 == RDQ_CL_QNAN);
  wire aln_inf0_e2 = (op0_class_e2 == RDQ_CL_INF);
  wire aln_inf1_e2 = (op1_class_e2 == RDQ_CL_INF);

  wire aln_esign0_e2 = op0_sign_e2;
  wire aln_esign1_e2 = op1_sign_e2 ^ sub_op_e2;

  wire aln_any_nan_e2 = aln_nan0_e2 | aln_nan1_e2;
  wire aln_any_snan_e2 = aln_snan0_e2 | aln_snan1_e2;
  wire aln_inf_clash_e2 = aln_inf0_e2 & aln_inf1_e2 & (aln_esign0_e2 ^ aln_esign1_e2);

  // ---------------------------------------------------------------------------
  // Decimal NaN operand choice
  // ---------------------------------------------------------------------------
  // Operand order decides: the first sNaN, otherwise the first qNaN.
  wire aln_pick_op1_e2 = ~aln_snan0_e2 & (aln_snan1_e2 | ~aln_nan0_e2);

  assign spec_nan_e2 = dec_e2 & aln_any_nan_e2;
  assign spec_nan_op1_e2 = aln_pick_op1_e2;

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  assign spec_e2 = aln_any_nan_e2 | aln_inf0_e2 | aln_inf1_e2;
  assign spec_class_e2 = (aln_any_nan_e2 | aln_inf_clash_e2) ? RDQ_CL_QNAN : RDQ_CL_INF;
  assign spec_invalid_e2 = aln_any_snan_e2 | aln_inf_clash_e2;

  // Binary NaN results and the invalid NaN are positive.
  always @* begin
    if (aln_any_nan_e2) begin
      spec_sign_e2 = dec_e2 & (aln_pick_op1_e2 ? op1_sign_e2 : op0_sign_e2);
    end else if (aln_inf_clash_e2) begin
      spec_sign_e2 = 1'b0;
    end else if (aln_inf0_e2) begin
      spec_sign_e2 = aln_esign0_e2;
    end else begin
      spec_sign_e2 = aln_esign1_e2;
    end
  end

endmodule
