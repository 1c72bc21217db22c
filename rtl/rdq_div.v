// ============================================================================
// rdq_div.v : divide engine, decimal and binary dividers
// ============================================================================
module rdq_div (
    clk,
    rst_n,
    iss_valid_e2,
    iss_opcode_e2,
    iss_format_e2,
    iss_rm_e2,
    iss_host_e2,
    unp0_sign_e2,
    unp0_class_e2,
    unp0_coef_e2,
    unp0_exp_e2,
    unp0_lzc_e2,
    unp0_nsig_e2,
    unp0_nexp_e2,
    unp1_sign_e2,
    unp1_class_e2,
    unp1_coef_e2,
    unp1_exp_e2,
    unp1_lzc_e2,
    unp1_nsig_e2,
    unp1_nexp_e2,
    cr_enables,
    iss_div_cancel,
    div_ec_valid,
    div_ec_ok,
    div_valid_e4,
    div_sum_e4,
    div_carry_e4,
    div_cin_e4,
    div_sticky_e4,
    div_sign_e4,
    div_exp_e4,
    div_pref_e4,
    div_spec_e4,
    div_spec_class_e4,
    div_spec_sign_e4,
    div_spec_pay_e4,
    div_spec_flags_e4,
    div_chk_e6
);
  `include "rdq_defs.vh"

  localparam integer DIV_CLS_W = 3;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire iss_valid_e2;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e2;
  input wire [RDQ_FMT_W-1:0] iss_format_e2;
  input wire [RDQ_RM_W-1:0] iss_rm_e2;
  input wire [RDQ_HOST_W-1:0] iss_host_e2;
  input wire unp0_sign_e2;
  input wire [DIV_CLS_W-1:0] unp0_class_e2;
  input wire [RDQ_COEF_W-1:0] unp0_coef_e2;
  input wire [RDQ_EXP_W-1:0] unp0_exp_e2;
  input wire [RDQ_LZC_W-1:0] unp0_lzc_e2;
  input wire [RDQ_BSIG_W-1:0] unp0_nsig_e2;
  input wire [RDQ_EXP_W-1:0] unp0_nexp_e2;
  input wire unp1_sign_e2;
  input wire [DIV_CLS_W-1:0] unp1_class_e2;
  input wire [RDQ_COEF_W-1:0] unp1_coef_e2;
  input wire [RDQ_EXP_W-1:0] unp1_exp_e2;
  input wire [RDQ_LZC_W-1:0] unp1_lzc_e2;
  input wire [RDQ_BSIG_W-1:0] unp1_nsig_e2;
  input wire [RDQ_EXP_W-1:0] unp1_nexp_e2;
  input wire [RDQ_FLAG_W-1:0] cr_enables;
  input wire iss_div_cancel;

  output wire div_ec_valid;
  output wire div_ec_ok;
  output wire div_valid_e4;
  output wire [RDQ_WIN_W-1:0] div_sum_e4;
  output wire [RDQ_WIN_W-1:0] div_carry_e4;
  output wire div_cin_e4;
  output wire div_sticky_e4;
  output wire div_sign_e4;
  output wire [RDQ_EXP_W-1:0] div_exp_e4;
  output wire [RDQ_EXP_W-1:0] div_pref_e4;
  output wire div_spec_e4;
  output wire [DIV_CLS_W-1:0] div_spec_class_e4;
  output wire div_spec_sign_e4;
  output wire [RDQ_COEF_W-1:0] div_spec_pay_e4;
  output wire [RDQ_FLAG_W-1:0] div_spec_flags_e4;
  output wire [1:0] div_chk_e6;

  // ---------------------------------------------------------------------------
  // Early commit
  // ---------------------------------------------------------------------------
  rdq_div_ec u_ec (
      .clk           (clk),
      .rst_n         (rst_n),
      .iss_valid_e2  (iss_valid_e2),
      .iss_opcode_e2 (iss_opcode_e2),
      .iss_format_e2 (iss_format_e2),
      .unp0_sign_e2  (unp0_sign_e2),
      .unp0_class_e2 (unp0_class_e2),
      .unp0_exp_e2   (unp0_exp_e2),
      .unp0_lzc_e2   (unp0_lzc_e2),
      .unp0_nexp_e2  (unp0_nexp_e2),
      .unp1_class_e2 (unp1_class_e2),
      .unp1_exp_e2   (unp1_exp_e2),
      .unp1_lzc_e2   (unp1_lzc_e2),
      .unp1_nexp_e2  (unp1_nexp_e2),
      .cr_enables    (cr_enables),
      .iss_div_cancel(iss_div_cancel),
      .div_ec_valid  (div_ec_valid),
      .div_ec_ok     (div_ec_ok)
  );

  // ---------------------------------------------------------------------------
  // Decimal divider and square root
  // ---------------------------------------------------------------------------
  // Each divider starts on its own formats, DIV and SQRT alike. The issue
  // unit lets one divide or square root run at a time across both.
  wire ddiv_valid_e4;
  wire [RDQ_WIN_W-1:0] ddiv_sum_e4;
  wire [RDQ_WIN_W-1:0] ddiv_carry_e4;
  wire ddiv_cin_e4;
  wire ddiv_sticky_e4;
  wire ddiv_sign_e4;
  wire [RDQ_EXP_W-1:0] ddiv_exp_e4;
  wire [RDQ_EXP_W-1:0] ddiv_pref_e4;
  wire ddiv_spec_e4;
  wire [DIV_CLS_W-1:0] ddiv_spec_class_e4;
  wire ddiv_spec_sign_e4;
  wire [RDQ_COEF_W-1:0] ddiv_spec_pay_e4;
  wire [RDQ_FLAG_W-1:0] ddiv_spec_flags_e4;
  wire ddiv_chk_e6;

  rdq_ddiv u_ddiv (
      .clk               (clk),
      .rst_n             (rst_n),
      .iss_valid_e2      (iss_valid_e2),
      .iss_opcode_e2     (iss_opcode_e2),
      .iss_format_e2     (iss_format_e2),
      .iss_rm_e2         (iss_rm_e2),
      .unp0_sign_e2      (unp0_sign_e2),
      .unp0_class_e2     (unp0_class_e2),
      .unp0_coef_e2      (unp0_coef_e2),
      .unp0_exp_e2       (unp0_exp_e2),
      .unp0_lzc_e2       (unp0_lzc_e2),
      .unp1_sign_e2      (unp1_sign_e2),
      .unp1_class_e2     (unp1_class_e2),
      .unp1_coef_e2      (unp1_coef_e2),
      .unp1_exp_e2       (unp1_exp_e2),
      .unp1_lzc_e2       (unp1_lzc_e2),
      .iss_div_cancel    (iss_div_cancel),
      .ddiv_valid_e4     (ddiv_valid_e4),
      .ddiv_sum_e4       (ddiv_sum_e4),
      .ddiv_carry_e4     (ddiv_carry_e4),
      .ddiv_cin_e4       (ddiv_cin_e4),
      .ddiv_sticky_e4    (ddiv_sticky_e4),
      .ddiv_sign_e4      (ddiv_sign_e4),
      .ddiv_exp_e4       (ddiv_exp_e4),
      .ddiv_pref_e4      (ddiv_pref_e4),
      .ddiv_spec_e4      (ddiv_spec_e4),
      .ddiv_spec_class_e4(ddiv_spec_class_e4),
      .ddiv_spec_sign_e4 (ddiv_spec_sign_e4),
      .ddiv_spec_pay_e4  (ddiv_spec_pay_e4),
      .ddiv_spec_flags_e4(ddiv_spec_flags_e4),
      .ddiv_chk_e6       (ddiv_chk_e6)
  );

  // ---------------------------------------------------------------------------
  // Binary divider and square root
  // ---------------------------------------------------------------------------
  wire bdiv_valid_e4;
  wire [RDQ_WIN_W-1:0] bdiv_sum_e4;
  wire [RDQ_WIN_W-1:0] bdiv_carry_e4;
  wire bdiv_cin_e4;
  wire bdiv_sticky_e4;
  wire bdiv_sign_e4;
  wire [RDQ_EXP_W-1:0] bdiv_exp_e4;
  wire [RDQ_EXP_W-1:0] bdiv_pref_e4;
  wire bdiv_spec_e4;
  wire [DIV_CLS_W-1:0] bdiv_spec_class_e4;
  wire bdiv_spec_sign_e4;
  wire [RDQ_COEF_W-1:0] bdiv_spec_pay_e4;
  wire [RDQ_FLAG_W-1:0] bdiv_spec_flags_e4;
  wire bdiv_chk_e6;

  rdq_bdiv u_bdiv (
      .clk               (clk),
      .rst_n             (rst_n),
      .iss_valid_e2      (iss_valid_e2),
      .iss_opcode_e2     (iss_opcode_e2),
      .iss_format_e2     (iss_format_e2),
      .unp0_sign_e2      (unp0_sign_e2),
      .unp0_class_e2     (unp0_class_e2),
      .unp0_nsig_e2      (unp0_nsig_e2),
      .unp0_nexp_e2      (unp0_nexp_e2),
      .unp1_sign_e2      (unp1_sign_e2),
      .unp1_class_e2     (unp1_class_e2),
      .unp1_nsig_e2      (unp1_nsig_e2),
      .unp1_nexp_e2      (unp1_nexp_e2),
      .iss_div_cancel    (iss_div_cancel),
      .bdiv_valid_e4     (bdiv_valid_e4),
      .bdiv_sum_e4       (bdiv_sum_e4),
      .bdiv_carry_e4     (bdiv_carry_e4),
      .bdiv_cin_e4       (bdiv_cin_e4),
      .bdiv_sticky_e4    (bdiv_sticky_e4),
      .bdiv_sign_e4      (bdiv_sign_e4),
      .bdiv_exp_e4       (bdiv_exp_e4),
      .bdiv_pref_e4      (bdiv_pref_e4),
      .bdiv_spec_e4      (bdiv_spec_e4),
      .bdiv_spec_class_e4(bdiv_spec_class_e4),
      .bdiv_spec_sign_e4 (bdiv_spec_sign_e4),
      .bdiv_spec_pay_e4  (bdiv_spec_pay_e4),
      .bdiv_spec_flags_e4(bdiv_spec_flags_e4),
      .bdiv_chk_e6       (bdiv_chk_e6)
  );

  // ---------------------------------------------------------------------------
  // Result merge
  // ---------------------------------------------------------------------------
  // Each bundle is masked by its own valid before the OR, so the result does
  // not depend on what the idle divider leaves on its outputs.
  wire ddiv_take = ddiv_valid_e4;
  wire bdiv_take = bdiv_valid_e4;

  assign div_valid_e4 = ddiv_take | bdiv_take;
  assign div_sum_e4 = ({RDQ_WIN_W{ddiv_take}} & ddiv_sum_e4) |
      ({RDQ_WIN_W{bdiv_take}} & bdiv_sum_e4);
  assign div_carry_e4 = ({RDQ_WIN_W{ddiv_take}} & ddiv_carry_e4) |
      ({RDQ_WIN_W{bdiv_take}} & bdiv_carry_e4);
  assign div_cin_e4 = (ddiv_take & ddiv_cin_e4) | (bdiv_take & bdiv_cin_e4);
  assign div_sticky_e4 = (ddiv_take & ddiv_sticky_e4) | (bdiv_take & bdiv_sticky_e4);
  assign div_sign_e4 = (ddiv_take & ddiv_sign_e4) | (bdiv_take & bdiv_sign_e4);
  assign div_exp_e4 = ({RDQ_EXP_W{ddiv_take}} & ddiv_exp_e4) |
      ({RDQ_EXP_W{bdiv_take}} & bdiv_exp_e4);
  assign div_pref_e4 = ({RDQ_EXP_W{ddiv_take}} & ddiv_pref_e4) |
      ({RDQ_EXP_W{bdiv_take}} & bdiv_pref_e4);
  assign div_spec_e4 = (ddiv_take & ddiv_spec_e4) | (bdiv_take & bdiv_spec_e4);
  assign div_spec_class_e4 = ({DIV_CLS_W{ddiv_take}} & ddiv_spec_class_e4) |
      ({DIV_CLS_W{bdiv_take}} & bdiv_spec_class_e4);
  assign div_spec_sign_e4 = (ddiv_take & ddiv_spec_sign_e4) | (bdiv_take & bdiv_spec_sign_e4);
  assign div_spec_pay_e4 = ({RDQ_COEF_W{ddiv_take}} & ddiv_spec_pay_e4) |
      ({RDQ_COEF_W{bdiv_take}} & bdiv_spec_pay_e4);
  assign div_spec_flags_e4 = ({RDQ_FLAG_W{ddiv_take}} & ddiv_spec_flags_e4) |
      ({RDQ_FLAG_W{bdiv_take}} & bdiv_spec_flags_e4);

  // ---------------------------------------------------------------------------
  // Residue checks
  // ---------------------------------------------------------------------------
  // Each divider raises its own bit two cycles after its hand-over cycle
  assign div_chk_e6 = {bdiv_chk_e6, ddiv_chk_e6};

endmodule
