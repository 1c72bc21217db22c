// ============================================================================
// rdq_aln.v : operand swap and alignment, stages E2 and E3
// ============================================================================
module rdq_aln (
    clk,
    rst_n,
    iss_valid_e2,
    iss_opcode_e2,
    iss_format_e2,
    iss_valid_e3,
    iss_host_e2,
    op0_sign_e2,
    op0_class_e2,
    op0_coef_e2,
    op0_exp_e2,
    op0_lzc_e2,
    op1_sign_e2,
    op1_class_e2,
    op1_coef_e2,
    op1_exp_e2,
    op1_lzc_e2,
    aln_x_e4,
    aln_y_e4,
    aln_sticky_e4,
    aln_sub_e4,
    aln_sign_e4,
    aln_exp_e4,
    aln_pref_e4,
    aln_rsh_e4,
    aln_spec_e4,
    aln_spec_class_e4,
    aln_spec_sign_e4,
    aln_spec_pay_e4,
    aln_spec_flags_e4
);
  `include "rdq_defs.vh"
  `include "rdq_aln.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire iss_valid_e2;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e2;
  input wire [RDQ_FMT_W-1:0] iss_format_e2;
  input wire iss_valid_e3;
  input wire [RDQ_HOST_W-1:0] iss_host_e2;

  input wire op0_sign_e2;
  input wire [ALN_CLS_W-1:0] op0_class_e2;
  input wire [RDQ_COEF_W-1:0] op0_coef_e2;
  input wire [RDQ_EXP_W-1:0] op0_exp_e2;
  input wire [RDQ_LZC_W-1:0] op0_lzc_e2;

  input wire op1_sign_e2;
  input wire [ALN_CLS_W-1:0] op1_class_e2;
  input wire [RDQ_COEF_W-1:0] op1_coef_e2;
  input wire [RDQ_EXP_W-1:0] op1_exp_e2;
  input wire [RDQ_LZC_W-1:0] op1_lzc_e2;

  output wire [RDQ_WIN_W-1:0] aln_x_e4;
  output wire [RDQ_WIN_W-1:0] aln_y_e4;
  output wire aln_sticky_e4;
  output wire aln_sub_e4;
  output wire aln_sign_e4;
  output wire [RDQ_EXP_W-1:0] aln_exp_e4;
  output wire [RDQ_EXP_W-1:0] aln_pref_e4;
  output wire [ALN_RSH_W-1:0] aln_rsh_e4;
  output wire aln_spec_e4;
  output wire [ALN_CLS_W-1:0] aln_spec_class_e4;
  output wire aln_spec_sign_e4;
  output wire [RDQ_COEF_W-1:0] aln_spec_pay_e4;
  output wire [RDQ_FLAG_W-1:0] aln_spec_flags_e4;

  // ===========================================================================
  // E2
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // E2 to E3 bundle
  // ---------------------------------------------------------------------------
  wire [RDQ_WIN_W-1:0] aln_xwin_e3;
  wire [RDQ_WIN_W-1:0] aln_ywin_e3;
  wire [ALN_DSH_W-1:0] aln_xsh_e3;
  wire [ALN_BSH_W-1:0] aln_ysh_e3;
  wire [RDQ_EXP_W-1:0] aln_exp_e3;
  wire [RDQ_EXP_W-1:0] aln_pref_e3;
  wire [ALN_RSH_W-1:0] aln_rsh_e3;
  wire aln_sub_e3;
  wire aln_sign_e3;
  wire aln_spec_e3;
  wire [ALN_CLS_W-1:0] aln_spec_class_e3;
  wire aln_spec_sign_e3;
  wire aln_spec_nan_e3;
  wire aln_pay_from_y_e3;
  wire aln_invalid_e3;
  wire aln_swap_e3;
  wire aln_dec_e3;
  wire aln_cmpq_op_e3;
  wire aln_cmps_op_e3;
  wire aln_min_op_e3;
  wire aln_minmax_op_e3;
  wire aln_host_op_e3;
  wire [ALN_CODE_W-1:0] aln_code_e3;
  wire aln_op0_sign_e3;
  wire aln_op1_sign_e3;
  wire [ALN_CLS_W-1:0] aln_op0_class_e3;
  wire [ALN_CLS_W-1:0] aln_op1_class_e3;
  wire [RDQ_EXP_W-1:0] aln_field0_e3;
  wire [RDQ_EXP_W-1:0] aln_field1_e3;
  wire aln_q0_lt_e3;
  wire aln_q0_eq_e3;
  wire aln_dz_e3;
  wire aln_cvtw_e3;
  wire aln_cvtn_e3;
  wire aln_cvtn_d32_e3;
  wire aln_fromint_e3;
  wire aln_bpass_e3;
  wire [ALN_DSH_W-1:0] aln_lzc0_e3;
  wire aln_logb_e3;
  wire [ALN_LOGB_W-1:0] aln_logb_abs_e3;

  rdq_aln_e2 u_e2 (
      .clk              (clk),
      .iss_valid_e2     (iss_valid_e2),
      .iss_opcode_e2    (iss_opcode_e2),
      .iss_format_e2    (iss_format_e2),
      .iss_host_e2      (iss_host_e2),
      .op0_sign_e2      (op0_sign_e2),
      .op0_class_e2     (op0_class_e2),
      .op0_coef_e2      (op0_coef_e2),
      .op0_exp_e2       (op0_exp_e2),
      .op0_lzc_e2       (op0_lzc_e2),
      .op1_sign_e2      (op1_sign_e2),
      .op1_class_e2     (op1_class_e2),
      .op1_coef_e2      (op1_coef_e2),
      .op1_exp_e2       (op1_exp_e2),
      .op1_lzc_e2       (op1_lzc_e2),
      .aln_xwin_e3      (aln_xwin_e3),
      .aln_ywin_e3      (aln_ywin_e3),
      .aln_xsh_e3       (aln_xsh_e3),
      .aln_ysh_e3       (aln_ysh_e3),
      .aln_exp_e3       (aln_exp_e3),
      .aln_pref_e3      (aln_pref_e3),
      .aln_rsh_e3       (aln_rsh_e3),
      .aln_sub_e3       (aln_sub_e3),
      .aln_sign_e3      (aln_sign_e3),
      .aln_spec_e3      (aln_spec_e3),
      .aln_spec_class_e3(aln_spec_class_e3),
      .aln_spec_sign_e3 (aln_spec_sign_e3),
      .aln_spec_nan_e3  (aln_spec_nan_e3),
      .aln_pay_from_y_e3(aln_pay_from_y_e3),
      .aln_invalid_e3   (aln_invalid_e3),
      .aln_swap_e3      (aln_swap_e3),
      .aln_dec_e3       (aln_dec_e3),
      .aln_cmpq_op_e3   (aln_cmpq_op_e3),
      .aln_cmps_op_e3   (aln_cmps_op_e3),
      .aln_min_op_e3    (aln_min_op_e3),
      .aln_minmax_op_e3 (aln_minmax_op_e3),
      .aln_host_op_e3   (aln_host_op_e3),
      .aln_code_e3      (aln_code_e3),
      .aln_op0_sign_e3  (aln_op0_sign_e3),
      .aln_op1_sign_e3  (aln_op1_sign_e3),
      .aln_op0_class_e3 (aln_op0_class_e3),
      .aln_op1_class_e3 (aln_op1_class_e3),
      .aln_field0_e3    (aln_field0_e3),
      .aln_field1_e3    (aln_field1_e3),
      .aln_q0_lt_e3     (aln_q0_lt_e3),
      .aln_q0_eq_e3     (aln_q0_eq_e3),
      .aln_dz_e3        (aln_dz_e3),
      .aln_cvtw_e3      (aln_cvtw_e3),
      .aln_cvtn_e3      (aln_cvtn_e3),
      .aln_cvtn_d32_e3  (aln_cvtn_d32_e3),
      .aln_fromint_e3   (aln_fromint_e3),
      .aln_bpass_e3     (aln_bpass_e3),
      .aln_lzc0_e3      (aln_lzc0_e3),
      .aln_logb_e3      (aln_logb_e3),
      .aln_logb_abs_e3  (aln_logb_abs_e3)
  );

  // ===========================================================================
  // E3
  // ===========================================================================

  rdq_aln_e3 u_e3 (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_valid_e3     (iss_valid_e3),
      .aln_xwin_e3      (aln_xwin_e3),
      .aln_ywin_e3      (aln_ywin_e3),
      .aln_xsh_e3       (aln_xsh_e3),
      .aln_ysh_e3       (aln_ysh_e3),
      .aln_exp_e3       (aln_exp_e3),
      .aln_pref_e3      (aln_pref_e3),
      .aln_rsh_e3       (aln_rsh_e3),
      .aln_sub_e3       (aln_sub_e3),
      .aln_sign_e3      (aln_sign_e3),
      .aln_spec_e3      (aln_spec_e3),
      .aln_spec_class_e3(aln_spec_class_e3),
      .aln_spec_sign_e3 (aln_spec_sign_e3),
      .aln_spec_nan_e3  (aln_spec_nan_e3),
      .aln_pay_from_y_e3(aln_pay_from_y_e3),
      .aln_invalid_e3   (aln_invalid_e3),
      .aln_swap_e3      (aln_swap_e3),
      .aln_dec_e3       (aln_dec_e3),
      .aln_cmpq_op_e3   (aln_cmpq_op_e3),
      .aln_cmps_op_e3   (aln_cmps_op_e3),
      .aln_min_op_e3    (aln_min_op_e3),
      .aln_minmax_op_e3 (aln_minmax_op_e3),
      .aln_host_op_e3   (aln_host_op_e3),
      .aln_code_e3      (aln_code_e3),
      .aln_op0_sign_e3  (aln_op0_sign_e3),
      .aln_op1_sign_e3  (aln_op1_sign_e3),
      .aln_op0_class_e3 (aln_op0_class_e3),
      .aln_op1_class_e3 (aln_op1_class_e3),
      .aln_field0_e3    (aln_field0_e3),
      .aln_field1_e3    (aln_field1_e3),
      .aln_q0_lt_e3     (aln_q0_lt_e3),
      .aln_q0_eq_e3     (aln_q0_eq_e3),
      .aln_dz_e3        (aln_dz_e3),
      .aln_cvtw_e3      (aln_cvtw_e3),
      .aln_cvtn_e3      (aln_cvtn_e3),
      .aln_cvtn_d32_e3  (aln_cvtn_d32_e3),
      .aln_fromint_e3   (aln_fromint_e3),
      .aln_bpass_e3     (aln_bpass_e3),
      .aln_lzc0_e3      (aln_lzc0_e3),
      .aln_logb_e3      (aln_logb_e3),
      .aln_logb_abs_e3  (aln_logb_abs_e3),
      .aln_x_e4         (aln_x_e4),
      .aln_y_e4         (aln_y_e4),
      .aln_sticky_e4    (aln_sticky_e4),
      .aln_sub_e4       (aln_sub_e4),
      .aln_sign_e4      (aln_sign_e4),
      .aln_exp_e4       (aln_exp_e4),
      .aln_pref_e4      (aln_pref_e4),
      .aln_rsh_e4       (aln_rsh_e4),
      .aln_spec_e4      (aln_spec_e4),
      .aln_spec_class_e4(aln_spec_class_e4),
      .aln_spec_sign_e4 (aln_spec_sign_e4),
      .aln_spec_pay_e4  (aln_spec_pay_e4),
      .aln_spec_flags_e4(aln_spec_flags_e4)
  );

endmodule
