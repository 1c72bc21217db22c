// ============================================================================
// rdq_aln_e2.v : exponent difference, swap and shift amounts, E2
// ============================================================================
module rdq_aln_e2 (
    clk,
    iss_valid_e2,
    iss_opcode_e2,
    iss_format_e2,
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
    aln_xwin_e3,
    aln_ywin_e3,
    aln_xsh_e3,
    aln_ysh_e3,
    aln_exp_e3,
    aln_pref_e3,
    aln_rsh_e3,
    aln_sub_e3,
    aln_sign_e3,
    aln_spec_e3,
    aln_spec_class_e3,
    aln_spec_sign_e3,
    aln_spec_nan_e3,
    aln_pay_from_y_e3,
    aln_invalid_e3,
    aln_swap_e3,
    aln_dec_e3,
    aln_cmpq_op_e3,
    aln_cmps_op_e3,
    aln_min_op_e3,
    aln_minmax_op_e3,
    aln_host_op_e3,
    aln_code_e3,
    aln_op0_sign_e3,
    aln_op1_sign_e3,
    aln_op0_class_e3,
    aln_op1_class_e3,
    aln_field0_e3,
    aln_field1_e3,
    aln_q0_lt_e3,
    aln_q0_eq_e3,
    aln_dz_e3,
    aln_cvtw_e3,
    aln_cvtn_e3,
    aln_cvtn_d32_e3,
    aln_fromint_e3,
    aln_bpass_e3,
    aln_lzc0_e3,
    aln_logb_e3,
    aln_logb_abs_e3
);
  `include "rdq_defs.vh"
  `include "rdq_aln.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;

  input wire iss_valid_e2;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e2;
  input wire [RDQ_FMT_W-1:0] iss_format_e2;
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

  output reg [RDQ_WIN_W-1:0] aln_xwin_e3;
  output reg [RDQ_WIN_W-1:0] aln_ywin_e3;
  output reg [ALN_DSH_W-1:0] aln_xsh_e3;
  output reg [ALN_BSH_W-1:0] aln_ysh_e3;
  output reg [RDQ_EXP_W-1:0] aln_exp_e3;
  output reg [RDQ_EXP_W-1:0] aln_pref_e3;
  output reg [ALN_RSH_W-1:0] aln_rsh_e3;
  output reg aln_sub_e3;
  output reg aln_sign_e3;
  output reg aln_spec_e3;
  output reg [ALN_CLS_W-1:0] aln_spec_class_e3;
  output reg aln_spec_sign_e3;
  output reg aln_spec_nan_e3;
  output reg aln_pay_from_y_e3;
  output reg aln_invalid_e3;
  output reg aln_swap_e3;
  output reg aln_dec_e3;
  output reg aln_cmpq_op_e3;
  output reg aln_cmps_op_e3;
  output reg aln_min_op_e3;
  output reg aln_minmax_op_e3;
  output reg aln_host_op_e3;
  output reg [ALN_CODE_W-1:0] aln_code_e3;
  output reg aln_op0_sign_e3;
  output reg aln_op1_sign_e3;
  output reg [ALN_CLS_W-1:0] aln_op0_class_e3;
  output reg [ALN_CLS_W-1:0] aln_op1_class_e3;
  output reg [RDQ_EXP_W-1:0] aln_field0_e3;
  output reg [RDQ_EXP_W-1:0] aln_field1_e3;
  output reg aln_q0_lt_e3;
  output reg aln_q0_eq_e3;
  output reg aln_dz_e3;
  output reg aln_cvtw_e3;
  output reg aln_cvtn_e3;
  output reg aln_cvtn_d32_e3;
  output reg aln_fromint_e3;
  output reg aln_bpass_e3;
  output reg [ALN_DSH_W-1:0] aln_lzc0_e3;
  output reg aln_logb_e3;
  output reg [ALN_LOGB_W-1:0] aln_logb_abs_e3;

  // ---------------------------------------------------------------------------
  // Format and operation
  // ---------------------------------------------------------------------------
  // Decimal32 only comes as the source of a widening conversion.
  wire aln_dec_e2 = (iss_format_e2 != RDQ_FMT_B64) & (iss_format_e2 != RDQ_FMT_B128);
  wire aln_sub_op_e2 = (iss_opcode_e2 == RDQ_OP_SUB);

  // Target sums take the bias together with the window low, the SCALEB
  // floor or the narrowing floor as one constant.
  localparam integer ALN_D64_LOW_BIAS = RDQ_D64_BIAS + ALN_DEC_LOW;
  localparam integer ALN_D128_LOW_BIAS = RDQ_D128_BIAS + ALN_DEC_LOW;
  localparam integer ALN_B128_LOW_BIAS = RDQ_B128_BIAS + ALN_DEC_LOW;
  localparam integer ALN_D64_FLOOR_BIAS = RDQ_D64_BIAS + ALN_D64_FLOOR;
  localparam integer ALN_D128_FLOOR_BIAS = RDQ_D128_BIAS + ALN_D128_FLOOR;
  localparam integer ALN_B128_FLOOR_BIAS = RDQ_B128_BIAS + ALN_D64_FLOOR;
  localparam integer ALN_D64_NFLOOR_BIAS = RDQ_D64_BIAS + ALN_D32_FLOOR;
  localparam integer ALN_D128_NFLOOR_BIAS = RDQ_D128_BIAS + ALN_D64_FLOOR;
  localparam integer ALN_B128_NFLOOR_BIAS = RDQ_B128_BIAS + ALN_D64_FLOOR;
  localparam integer ALN_D64_FLOOR_HIGH = ALN_D64_FLOOR_BIAS - ALN_D64_SCALE;
  localparam integer ALN_D128_FLOOR_HIGH = ALN_D128_FLOOR_BIAS - ALN_D128_SCALE;
  localparam integer ALN_B128_FLOOR_HIGH = ALN_B128_FLOOR_BIAS - ALN_D64_SCALE;
  localparam integer ALN_D64_FLOOR_LOW = ALN_D64_FLOOR_BIAS + ALN_D64_SCALE;
  localparam integer ALN_D128_FLOOR_LOW = ALN_D128_FLOOR_BIAS + ALN_D128_SCALE;
  localparam integer ALN_B128_FLOOR_LOW = ALN_B128_FLOOR_BIAS + ALN_D64_SCALE;
  localparam integer ALN_D64_NCUT_BIAS = ALN_D64_NFLOOR_BIAS - (RDQ_DIG16 - RDQ_DIG7);
  localparam integer ALN_D128_NCUT_BIAS = ALN_D128_NFLOOR_BIAS - (RDQ_DIG34 - RDQ_DIG16);
  localparam integer ALN_B128_NCUT_BIAS = ALN_B128_NFLOOR_BIAS - (RDQ_DIG34 - RDQ_DIG16);

  reg [RDQ_EXP_W-1:0] aln_bias_e2;
  reg [RDQ_EXP_W-1:0] aln_off_e2;
  reg [RDQ_EXP_W-1:0] aln_low_bias_e2;
  reg [RDQ_EXP_W-1:0] aln_floor_bias_e2;
  reg [RDQ_EXP_W-1:0] aln_floor_high_e2;
  reg [RDQ_EXP_W-1:0] aln_floor_low_e2;
  reg [RDQ_EXP_W-1:0] aln_nfloor_bias_e2;
  reg [RDQ_EXP_W-1:0] aln_ncut_bias_e2;

  always @* begin
    case (iss_format_e2)
      RDQ_FMT_D64: begin
        aln_bias_e2        = RDQ_D64_BIAS[RDQ_EXP_W-1:0];
        aln_off_e2         = ALN_OFF_D64[RDQ_EXP_W-1:0];
        aln_low_bias_e2    = ALN_D64_LOW_BIAS[RDQ_EXP_W-1:0];
        aln_floor_bias_e2  = ALN_D64_FLOOR_BIAS[RDQ_EXP_W-1:0];
        aln_floor_high_e2  = ALN_D64_FLOOR_HIGH[RDQ_EXP_W-1:0];
        aln_floor_low_e2   = ALN_D64_FLOOR_LOW[RDQ_EXP_W-1:0];
        aln_nfloor_bias_e2 = ALN_D64_NFLOOR_BIAS[RDQ_EXP_W-1:0];
        aln_ncut_bias_e2   = ALN_D64_NCUT_BIAS[RDQ_EXP_W-1:0];
      end
      RDQ_FMT_D128: begin
        aln_bias_e2        = RDQ_D128_BIAS[RDQ_EXP_W-1:0];
        aln_off_e2         = ALN_OFF_D128[RDQ_EXP_W-1:0];
        aln_low_bias_e2    = ALN_D128_LOW_BIAS[RDQ_EXP_W-1:0];
        aln_floor_bias_e2  = ALN_D128_FLOOR_BIAS[RDQ_EXP_W-1:0];
        aln_floor_high_e2  = ALN_D128_FLOOR_HIGH[RDQ_EXP_W-1:0];
        aln_floor_low_e2   = ALN_D128_FLOOR_LOW[RDQ_EXP_W-1:0];
        aln_nfloor_bias_e2 = ALN_D128_NFLOOR_BIAS[RDQ_EXP_W-1:0];
        aln_ncut_bias_e2   = ALN_D128_NCUT_BIAS[RDQ_EXP_W-1:0];
      end
      default: begin
        aln_bias_e2        = RDQ_B128_BIAS[RDQ_EXP_W-1:0];
        aln_off_e2         = ALN_OFF_B128[RDQ_EXP_W-1:0];
        aln_low_bias_e2    = ALN_B128_LOW_BIAS[RDQ_EXP_W-1:0];
        aln_floor_bias_e2  = ALN_B128_FLOOR_BIAS[RDQ_EXP_W-1:0];
        aln_floor_high_e2  = ALN_B128_FLOOR_HIGH[RDQ_EXP_W-1:0];
        aln_floor_low_e2   = ALN_B128_FLOOR_LOW[RDQ_EXP_W-1:0];
        aln_nfloor_bias_e2 = ALN_B128_NFLOOR_BIAS[RDQ_EXP_W-1:0];
        aln_ncut_bias_e2   = ALN_B128_NCUT_BIAS[RDQ_EXP_W-1:0];
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Exponent difference and swap
  // ---------------------------------------------------------------------------
  wire [ALN_DIF_W-1:0] aln_exp0_e2 = {2'b00, op0_exp_e2};
  wire [ALN_DIF_W-1:0] aln_exp1_e2 = {2'b00, op1_exp_e2};
  wire [ALN_DIF_W-1:0] aln_lzc0_e2 = {{(ALN_DIF_W - RDQ_LZC_W) {1'b0}}, op0_lzc_e2};
  wire [ALN_DIF_W-1:0] aln_lzc1_e2 = {{(ALN_DIF_W - RDQ_LZC_W) {1'b0}}, op1_lzc_e2};

  wire [ALN_DIF_W-1:0] aln_diff01_e2 = aln_exp0_e2 - aln_exp1_e2;
  wire [ALN_DIF_W-1:0] aln_diff10_e2 = aln_exp1_e2 - aln_exp0_e2;

  // Difference less the leading zeros of X, for either swap outcome. These
  // run beside the plain difference so that the swap, the left-shift limit
  // and the exponent selects all resolve after one adder.
  wire [ALN_DIF_W-1:0] aln_over0_e2 = aln_diff01_e2 - aln_lzc0_e2;
  wire [ALN_DIF_W-1:0] aln_over1_e2 = aln_diff10_e2 - aln_lzc1_e2;

  wire aln_swap_e2 = aln_diff01_e2[ALN_DIF_W-1];

  // A zero X, or one with room for the whole difference, takes all of it.
  wire aln_fit0_e2 = aln_over0_e2[ALN_DIF_W-1];
  wire aln_fit1_e2 = aln_over1_e2[ALN_DIF_W-1];
  wire aln_keep0_e2 = (op0_class_e2 == RDQ_CL_ZERO) | aln_fit0_e2;
  wire aln_keep1_e2 = (op1_class_e2 == RDQ_CL_ZERO) | aln_fit1_e2;

  // ---------------------------------------------------------------------------
  // Shift amounts
  // ---------------------------------------------------------------------------
  // Both swap outcomes are worked out in full, and the swap picks last, so
  // that it does not wait in front of the second subtraction.
  wire [ALN_DSH_W-1:0] aln_xsh0_e2 = ~aln_dec_e2 ? {ALN_DSH_W{1'b0}}
                                   : aln_fit0_e2 ? aln_diff01_e2[ALN_DSH_W-1:0]
                                   : op0_lzc_e2[ALN_DSH_W-1:0];
  wire [ALN_DSH_W-1:0] aln_xsh1_e2 = ~aln_dec_e2 ? {ALN_DSH_W{1'b0}}
                                   : aln_fit1_e2 ? aln_diff10_e2[ALN_DSH_W-1:0]
                                   : op1_lzc_e2[ALN_DSH_W-1:0];

  wire [RDQ_EXP_W-1:0] aln_rfull0_e2 = ~aln_dec_e2 ? aln_diff01_e2[RDQ_EXP_W-1:0]
                                     : aln_keep0_e2 ? {RDQ_EXP_W{1'b0}}
                                     : aln_over0_e2[RDQ_EXP_W-1:0];
  wire [RDQ_EXP_W-1:0] aln_rfull1_e2 = ~aln_dec_e2 ? aln_diff10_e2[RDQ_EXP_W-1:0]
                                     : aln_keep1_e2 ? {RDQ_EXP_W{1'b0}}
                                     : aln_over1_e2[RDQ_EXP_W-1:0];

  // Digit shifts of 64 and up clear the window just as 36 would.
  wire [ALN_RSH_W-1:0] aln_rsh0_e2 = (|aln_rfull0_e2[RDQ_EXP_W-1:ALN_RSH_W]) ? {ALN_RSH_W{1'b1}}
                                                                             : aln_rfull0_e2[ALN_RSH_W-1:0];
  wire [ALN_RSH_W-1:0] aln_rsh1_e2 = (|aln_rfull1_e2[RDQ_EXP_W-1:ALN_RSH_W]) ? {ALN_RSH_W{1'b1}}
                                                                             : aln_rfull1_e2[ALN_RSH_W-1:0];
  wire [ALN_DSH_W-1:0] aln_rdig0_e2 = (|aln_rfull0_e2[RDQ_EXP_W-1:ALN_DSH_W]) ? {ALN_DSH_W{1'b1}}
                                                                              : aln_rfull0_e2[ALN_DSH_W-1:0];
  wire [ALN_DSH_W-1:0] aln_rdig1_e2 = (|aln_rfull1_e2[RDQ_EXP_W-1:ALN_DSH_W]) ? {ALN_DSH_W{1'b1}}
                                                                              : aln_rfull1_e2[ALN_DSH_W-1:0];

  wire [ALN_DSH_W-1:0] aln_xsh_e2 = aln_swap_e2 ? aln_xsh1_e2 : aln_xsh0_e2;
  wire [ALN_RSH_W-1:0] aln_rsh_e2 = aln_swap_e2 ? aln_rsh1_e2 : aln_rsh0_e2;
  wire [ALN_DSH_W-1:0] aln_rdig_e2 = aln_swap_e2 ? aln_rdig1_e2 : aln_rdig0_e2;
  wire [ALN_BSH_W-1:0] aln_ysh_e2 = aln_dec_e2 ? {aln_rdig_e2, 2'b00} : aln_rsh_e2;

  // ---------------------------------------------------------------------------
  // Exponents
  // ---------------------------------------------------------------------------
  wire [RDQ_EXP_W-1:0] aln_pos0_e2 = op0_exp_e2 - aln_off_e2;
  wire [RDQ_EXP_W-1:0] aln_pos1_e2 = op1_exp_e2 - aln_off_e2;
  wire [RDQ_EXP_W-1:0] aln_posl0_e2 = aln_pos0_e2 - {{(RDQ_EXP_W - RDQ_LZC_W) {1'b0}}, op0_lzc_e2};
  wire [RDQ_EXP_W-1:0] aln_posl1_e2 = aln_pos1_e2 - {{(RDQ_EXP_W - RDQ_LZC_W) {1'b0}}, op1_lzc_e2};

  wire [RDQ_EXP_W-1:0] aln_exp0_sel_e2 = ~aln_dec_e2 ? aln_pos0_e2
                                       : aln_keep0_e2 ? aln_pos1_e2
                                       : aln_posl0_e2;
  wire [RDQ_EXP_W-1:0] aln_exp1_sel_e2 = ~aln_dec_e2 ? aln_pos1_e2
                                       : aln_keep1_e2 ? aln_pos0_e2
                                       : aln_posl1_e2;
  wire [RDQ_EXP_W-1:0] aln_exp_e2 = aln_swap_e2 ? aln_exp1_sel_e2 : aln_exp0_sel_e2;

  wire [RDQ_EXP_W-1:0] aln_pref_e2 = (aln_swap_e2 ? op0_exp_e2 : op1_exp_e2) - aln_bias_e2;

  // ---------------------------------------------------------------------------
  // Window placement and swap
  // ---------------------------------------------------------------------------
  wire [RDQ_WIN_W-1:0] aln_win0_e2 = aln_dec_e2
      ? {op0_coef_e2, {ALN_DEC_PAD{1'b0}}}
      : {1'b0, op0_coef_e2[RDQ_BSIG_W-1:0], {ALN_BIN_PAD{1'b0}}};
  wire [RDQ_WIN_W-1:0] aln_win1_e2 = aln_dec_e2
      ? {op1_coef_e2, {ALN_DEC_PAD{1'b0}}}
      : {1'b0, op1_coef_e2[RDQ_BSIG_W-1:0], {ALN_BIN_PAD{1'b0}}};

  wire [RDQ_WIN_W-1:0] aln_xwin_e2 = aln_swap_e2 ? aln_win1_e2 : aln_win0_e2;
  wire [RDQ_WIN_W-1:0] aln_ywin_e2 = aln_swap_e2 ? aln_win0_e2 : aln_win1_e2;

  // ---------------------------------------------------------------------------
  // Signs
  // ---------------------------------------------------------------------------
  wire aln_esign1_e2 = op1_sign_e2 ^ aln_sub_op_e2;
  wire aln_sign_e2 = aln_swap_e2 ? aln_esign1_e2 : op0_sign_e2;
  wire aln_sub_e2 = op0_sign_e2 ^ aln_esign1_e2;

  // ---------------------------------------------------------------------------
  // Special results
  // ---------------------------------------------------------------------------
  wire aln_spec_e2;
  wire [ALN_CLS_W-1:0] aln_spec_class_e2;
  wire aln_spec_sign_e2;
  wire aln_spec_nan_e2;
  wire aln_spec_nan_op1_e2;
  wire aln_spec_invalid_e2;

  rdq_aln_spec u_spec (
      .dec_e2         (aln_dec_e2),
      .sub_op_e2      (aln_sub_op_e2),
      .op0_sign_e2    (op0_sign_e2),
      .op0_class_e2   (op0_class_e2),
      .op1_sign_e2    (op1_sign_e2),
      .op1_class_e2   (op1_class_e2),
      .spec_e2        (aln_spec_e2),
      .spec_class_e2  (aln_spec_class_e2),
      .spec_sign_e2   (aln_spec_sign_e2),
      .spec_nan_e2    (aln_spec_nan_e2),
      .spec_nan_op1_e2(aln_spec_nan_op1_e2),
      .spec_invalid_e2(aln_spec_invalid_e2)
  );

  // The payload travels in the placed window of its operand, so only its
  // side is recorded here.
  wire aln_pay_from_y_e2 = aln_spec_nan_op1_e2 ^ aln_swap_e2;

  // ---------------------------------------------------------------------------
  // Compare, class and sameQuantum operations
  // ---------------------------------------------------------------------------
  wire aln_cmpq_op_e2 = iss_opcode_e2 == RDQ_OP_CMPQ;
  wire aln_cmps_op_e2 = iss_opcode_e2 == RDQ_OP_CMPS;
  wire aln_min_op_e2 = iss_opcode_e2 == RDQ_OP_MIN;
  wire aln_max_op_e2 = iss_opcode_e2 == RDQ_OP_MAX;
  wire aln_class_op_e2 = iss_opcode_e2 == RDQ_OP_CLASS;
  wire aln_sameq_op_e2 = iss_opcode_e2 == RDQ_OP_SAMEQ;
  wire aln_host_op_e2 = aln_cmpq_op_e2 | aln_cmps_op_e2 | aln_class_op_e2 | aln_sameq_op_e2;

  reg [ALN_CODE_W-1:0] aln_class_code_e2;

  always @* begin
    case (op0_class_e2)
      RDQ_CL_SNAN: aln_class_code_e2 = RDQ_CLS_SNAN;
      RDQ_CL_QNAN: aln_class_code_e2 = RDQ_CLS_QNAN;
      RDQ_CL_INF:  aln_class_code_e2 = op0_sign_e2 ? RDQ_CLS_NINF : RDQ_CLS_PINF;
      RDQ_CL_ZERO: aln_class_code_e2 = op0_sign_e2 ? RDQ_CLS_NZERO : RDQ_CLS_PZERO;
      RDQ_CL_SUB:  aln_class_code_e2 = op0_sign_e2 ? RDQ_CLS_NSUB : RDQ_CLS_PSUB;
      default:     aln_class_code_e2 = op0_sign_e2 ? RDQ_CLS_NNORM : RDQ_CLS_PNORM;
    endcase
  end

  wire aln_nan0_e2 = (op0_class_e2 == RDQ_CL_QNAN) | (op0_class_e2 == RDQ_CL_SNAN);
  wire aln_nan1_e2 = (op1_class_e2 == RDQ_CL_QNAN) | (op1_class_e2 == RDQ_CL_SNAN);
  wire aln_inf0_e2 = op0_class_e2 == RDQ_CL_INF;
  wire aln_inf1_e2 = op1_class_e2 == RDQ_CL_INF;
  wire aln_q0_eq_e2 = op0_exp_e2 == op1_exp_e2;
  wire aln_sameq_e2 = (aln_nan0_e2 & aln_nan1_e2) | (aln_inf0_e2 & aln_inf1_e2) |
      (~aln_nan0_e2 & ~aln_nan1_e2 & ~aln_inf0_e2 & ~aln_inf1_e2 & aln_q0_eq_e2);

  // Widening: the exponent field rebiased to the wider format, and a
  // binary64 subnormal normalized (its significand is shifted in E3)
  localparam integer ALN_D32_WIDEN = RDQ_D64_BIAS - RDQ_D32_BIAS;
  localparam integer ALN_D64_WIDEN = RDQ_D128_BIAS - RDQ_D64_BIAS;
  localparam integer ALN_B64_WIDEN = RDQ_B128_BIAS - RDQ_B64_BIAS;
  wire aln_cvtw_op_e2 = iss_opcode_e2 == RDQ_OP_CVTW;
  wire [RDQ_EXP_W-1:0] aln_widen_e2 = (iss_format_e2 == RDQ_FMT_D32) ?
      ALN_D32_WIDEN[RDQ_EXP_W-1:0] : (iss_format_e2 == RDQ_FMT_D64) ?
      ALN_D64_WIDEN[RDQ_EXP_W-1:0] : ALN_B64_WIDEN[RDQ_EXP_W-1:0];
  wire [RDQ_EXP_W-1:0] aln_wide_field_e2 = (~aln_dec_e2 & (op0_class_e2 == RDQ_CL_ZERO)) ?
      {RDQ_EXP_W{1'b0}} : op0_exp_e2 + aln_widen_e2 - (aln_dec_e2 ? {RDQ_EXP_W{1'b0}} :
      {{(RDQ_EXP_W - RDQ_LZC_W) {1'b0}}, op0_lzc_e2});

  wire [ALN_CODE_W-1:0] aln_code_e2 = aln_class_op_e2 ? aln_class_code_e2 :
      {{(ALN_CODE_W - 1) {1'b0}}, aln_sameq_e2};

  // ---------------------------------------------------------------------------
  // Rounding to a target exponent
  // ---------------------------------------------------------------------------
  // RINT, SCALEB, QUANT and CVTN place operand 0 with its digit 2 at a target
  // exponent T: shifted right into sticky (Y) when T is above its exponent,
  // or left (X) for a QUANT to a lower exponent. LOGB writes its integer
  // into X in E3. The adder then rounds at position 2.
  wire aln_rint_op_e2 = (iss_opcode_e2 == RDQ_OP_RINT) | (iss_opcode_e2 == RDQ_OP_RINTX);
  wire aln_scaleb_op_e2 = iss_opcode_e2 == RDQ_OP_SCALEB;
  wire aln_logb_op_e2 = iss_opcode_e2 == RDQ_OP_LOGB;
  wire aln_quant_op_e2 = iss_opcode_e2 == RDQ_OP_QUANT;
  wire aln_unary_op_e2 = aln_rint_op_e2 | aln_scaleb_op_e2 | aln_logb_op_e2;
  wire aln_d128_src_e2 = iss_format_e2 == RDQ_FMT_D128;
  wire aln_d64_src_e2 = iss_format_e2 == RDQ_FMT_D64;
  wire aln_narrow_op_e2 = iss_opcode_e2 == RDQ_OP_CVTN;
  wire aln_cvtn_op_e2 = (aln_d128_src_e2 | aln_d64_src_e2) & aln_narrow_op_e2;
  wire aln_cvtn_d32_e2 = aln_d64_src_e2 & aln_narrow_op_e2;
  wire aln_target_op_e2 = aln_dec_e2 & (aln_unary_op_e2 | aln_quant_op_e2 | aln_cvtn_op_e2);

  wire signed [RDQ_EXP_W-1:0] aln_q0_e2 = op0_exp_e2 - aln_bias_e2;
  wire signed [RDQ_EXP_W-1:0] aln_q1_e2 = op1_exp_e2 - aln_bias_e2;

  // Scale count, saturated
  wire aln_d128_e2 = iss_format_e2 == RDQ_FMT_D128;
  localparam signed [RDQ_HOST_W-1:0] ALN_D64_SCALE_S = {{(RDQ_HOST_W - 32) {1'b0}}, ALN_D64_SCALE};
  localparam signed [RDQ_HOST_W-1:0] ALN_D128_SCALE_S = {
    {(RDQ_HOST_W - 32) {1'b0}}, ALN_D128_SCALE
  };
  wire signed [RDQ_HOST_W-1:0] aln_count_e2 = iss_host_e2;
  wire signed [RDQ_HOST_W-1:0] aln_count_lim_e2 = aln_d128_e2 ? ALN_D128_SCALE_S : ALN_D64_SCALE_S;
  wire aln_count_high_e2 = aln_count_e2 > aln_count_lim_e2;
  wire aln_count_low_e2 = aln_count_e2 < -aln_count_lim_e2;
  wire [RDQ_EXP_W-1:0] aln_count_lim16_e2 = aln_count_lim_e2[RDQ_EXP_W-1:0];
  wire [RDQ_EXP_W-1:0] aln_count_sat_e2 = aln_count_high_e2 ? aln_count_lim16_e2 :
      aln_count_low_e2 ? -aln_count_lim16_e2 : iss_host_e2[RDQ_EXP_W-1:0];

  localparam signed [RDQ_EXP_W-1:0] ALN_D64_FLOOR_S = ALN_D64_FLOOR[RDQ_EXP_W-1:0];
  localparam signed [RDQ_EXP_W-1:0] ALN_D128_FLOOR_S = ALN_D128_FLOOR[RDQ_EXP_W-1:0];
  wire signed [RDQ_EXP_W-1:0] aln_floor_e2 = aln_d128_e2 ? ALN_D128_FLOOR_S : ALN_D64_FLOOR_S;

  // Narrowing: the coefficient is cut to the narrower P digits above the
  // round position, and the narrower subnormal position must stay inside
  // the window.
  localparam integer ALN_NARROW64_GAP = RDQ_DIG34 - RDQ_DIG16;
  localparam integer ALN_NARROW32_GAP = RDQ_DIG16 - RDQ_DIG7;
  localparam signed [RDQ_EXP_W-1:0] ALN_D32_FLOOR_S = ALN_D32_FLOOR[RDQ_EXP_W-1:0];
  wire [RDQ_LZC_W-1:0] aln_narrow_gap_e2 = aln_cvtn_d32_e2 ? ALN_NARROW32_GAP[RDQ_LZC_W-1:0] :
      ALN_NARROW64_GAP[RDQ_LZC_W-1:0];
  wire [RDQ_EXP_W-1:0] aln_narrow_cut_e2 = (op0_lzc_e2 < aln_narrow_gap_e2) ?
      {{(RDQ_EXP_W - RDQ_LZC_W) {1'b0}}, aln_narrow_gap_e2 - op0_lzc_e2} : {RDQ_EXP_W{1'b0}};
  wire signed [RDQ_EXP_W-1:0] aln_narrow_floor_e2 = aln_cvtn_d32_e2 ? ALN_D32_FLOOR_S :
      ALN_D64_FLOOR_S;

  // Target T, its distance above the source exponent and T less the window
  // low. Every sum starts from the fields, so none waits for the clamp of T
  // to its floor. The signs are exact while exponent fields stay below 2^14
  // in the decimal formats and 2^15 in binary ones, which is all the
  // unpacker makes.
  wire [RDQ_EXP_W-1:0] aln_scaled_e2 = op0_exp_e2 + aln_count_sat_e2 - aln_bias_e2;
  wire [RDQ_EXP_W-1:0] aln_scaled_low_e2 = op0_exp_e2 + aln_count_sat_e2 - aln_low_bias_e2;
  wire [RDQ_EXP_W-1:0] aln_scaled_lift_e2 = aln_floor_bias_e2 - op0_exp_e2 - aln_count_sat_e2;

  // The floor test of SCALEB is made for each saturation case, so it does
  // not wait for the saturated count.
  wire [RDQ_EXP_W-1:0] aln_count_free_e2 = iss_host_e2[RDQ_EXP_W-1:0];
  wire [RDQ_EXP_W-1:0] aln_scaled_over_e2 = op0_exp_e2 + aln_count_free_e2 - aln_floor_bias_e2;
  wire [RDQ_EXP_W-1:0] aln_scaled_high_e2 = op0_exp_e2 - aln_floor_high_e2;
  wire [RDQ_EXP_W-1:0] aln_scaled_low_over_e2 = op0_exp_e2 - aln_floor_low_e2;
  wire aln_scaled_under_e2 = aln_count_high_e2 ? aln_scaled_high_e2[RDQ_EXP_W-1] :
      aln_count_low_e2 ? aln_scaled_low_over_e2[RDQ_EXP_W-1] : aln_scaled_over_e2[RDQ_EXP_W-1];

  wire aln_rint_under_e2 = op0_exp_e2 < aln_bias_e2;
  wire [RDQ_EXP_W-1:0] aln_rint_lift_e2 = aln_bias_e2 - op0_exp_e2;
  wire [RDQ_EXP_W-1:0] aln_q0_low_e2 = op0_exp_e2 - aln_low_bias_e2;

  // The narrowed exponent q + max(0, gap - lzc) is under the floor when
  // both of its arms are, which keeps the cut out of the test.
  wire [RDQ_EXP_W-1:0] aln_narrow_cut_over_e2 = op0_exp_e2 - aln_lzc0_e2[RDQ_EXP_W-1:0] -
      aln_ncut_bias_e2;
  wire aln_narrow_under_e2 = (op0_exp_e2 < aln_nfloor_bias_e2) &
      aln_narrow_cut_over_e2[RDQ_EXP_W-1];
  wire [RDQ_EXP_W-1:0] aln_narrow_lift_e2 = aln_nfloor_bias_e2 - op0_exp_e2;
  wire [RDQ_EXP_W-1:0] aln_narrow_low_e2 = op0_exp_e2 + aln_narrow_cut_e2 - aln_low_bias_e2;

  wire [RDQ_EXP_W-1:0] aln_q1_low_e2 = op1_exp_e2 - aln_low_bias_e2;

  reg [RDQ_EXP_W-1:0] aln_tdist_e2;
  reg [RDQ_EXP_W-1:0] aln_texp_e2;
  reg signed [RDQ_EXP_W-1:0] aln_tpref_e2;

  always @* begin
    if (aln_scaleb_op_e2) begin
      aln_tdist_e2 = aln_scaled_under_e2 ? aln_scaled_lift_e2 : {RDQ_EXP_W{1'b0}};
      aln_texp_e2  = aln_scaled_under_e2 ? aln_floor_e2 - ALN_DEC_LOW[RDQ_EXP_W-1:0] :
          aln_scaled_low_e2;
      aln_tpref_e2 = aln_scaled_e2;
    end else if (aln_rint_op_e2) begin
      aln_tdist_e2 = aln_rint_under_e2 ? aln_rint_lift_e2 : {RDQ_EXP_W{1'b0}};
      aln_texp_e2  = aln_rint_under_e2 ? -ALN_DEC_LOW[RDQ_EXP_W-1:0] : aln_q0_low_e2;
      aln_tpref_e2 = aln_rint_under_e2 ? {RDQ_EXP_W{1'b0}} : aln_q0_e2;
    end else if (aln_cvtn_op_e2) begin
      aln_tdist_e2 = aln_narrow_under_e2 ? aln_narrow_lift_e2 : aln_narrow_cut_e2;
      aln_texp_e2  = aln_narrow_under_e2 ? aln_narrow_floor_e2 - ALN_DEC_LOW[RDQ_EXP_W-1:0] :
          aln_narrow_low_e2;
      aln_tpref_e2 = aln_q0_e2;
    end else if (aln_quant_op_e2) begin
      aln_tdist_e2 = aln_diff10_e2[RDQ_EXP_W-1:0];
      aln_texp_e2  = aln_q1_low_e2;
      aln_tpref_e2 = aln_q1_e2;
    end else begin
      aln_tdist_e2 = {RDQ_EXP_W{1'b0}};
      aln_texp_e2  = -ALN_DEC_LOW[RDQ_EXP_W-1:0];
      aln_tpref_e2 = {RDQ_EXP_W{1'b0}};
    end
  end

  // Only QUANT places to the left. Every other target lies at or above the
  // operand's own exponent, so the side is known from the fields alone.
  wire aln_tleft_e2 = aln_quant_op_e2 & aln_diff10_e2[ALN_DIF_W-1];
  wire [ALN_DSH_W-1:0] aln_tsh_e2 = (|aln_tdist_e2[RDQ_EXP_W-1:ALN_DSH_W]) ? {ALN_DSH_W{1'b1}} :
      aln_tdist_e2[ALN_DSH_W-1:0];

  // QUANT to a lower exponent must keep every digit, so the lift may not
  // exceed the leading zeros.
  wire [ALN_DIF_W-1:0] aln_tspare_e2 = aln_exp1_e2 + aln_lzc0_e2 - aln_exp0_e2;
  wire aln_tover_e2 = aln_quant_op_e2 & (op0_class_e2 != RDQ_CL_ZERO) & aln_tspare_e2[ALN_DIF_W-1];

  // logB of a finite non-zero operand, as sign and magnitude
  localparam integer ALN_D64_TOP = RDQ_DIG16 - 1 - RDQ_D64_BIAS;
  localparam integer ALN_D128_TOP = RDQ_DIG34 - 1 - RDQ_D128_BIAS;
  wire [ALN_LOGB_W:0] aln_top_off_e2 = aln_d128_e2 ? ALN_D128_TOP[ALN_LOGB_W:0] :
      ALN_D64_TOP[ALN_LOGB_W:0];
  wire [ALN_LOGB_W:0] aln_logb_e2 = op0_exp_e2[ALN_LOGB_W:0] + aln_top_off_e2 -
      {{(ALN_LOGB_W + 1 - RDQ_LZC_W) {1'b0}}, op0_lzc_e2};
  wire aln_logb_neg_e2 = aln_logb_e2[ALN_LOGB_W];
  wire [ALN_LOGB_W-1:0] aln_logb_abs_e2 = aln_logb_neg_e2 ?
      (~aln_logb_e2[ALN_LOGB_W-1:0] + 1'b1) : aln_logb_e2[ALN_LOGB_W-1:0];

  // ---------------------------------------------------------------------------
  // Binary128 and 64-bit integers
  // ---------------------------------------------------------------------------
  wire aln_snan0_e2 = op0_class_e2 == RDQ_CL_SNAN;
  wire aln_zero0_e2 = op0_class_e2 == RDQ_CL_ZERO;

  // To an integer: the units bit goes to window bit 30, where the adder
  // rounds, and a magnitude of 2^65 or more leaves as an infinity.
  localparam integer ALN_INT_UNIT = RDQ_B128_BIAS + RDQ_BSIG_W - 1;
  localparam integer ALN_INT_HUGE = RDQ_B128_BIAS + 65;
  wire aln_b128_e2 = iss_format_e2 == RDQ_FMT_B128;
  wire aln_toint_op_e2 = aln_b128_e2 &
      ((iss_opcode_e2 == RDQ_OP_CVTFS) | (iss_opcode_e2 == RDQ_OP_CVTFU));
  wire [RDQ_EXP_W-1:0] aln_int_rsh_e2 = ALN_INT_UNIT[RDQ_EXP_W-1:0] - op0_exp_e2;
  wire aln_int_huge_e2 = ~aln_nan0_e2 & ~aln_inf0_e2 & (op0_exp_e2 >= ALN_INT_HUGE[RDQ_EXP_W-1:0]);
  wire [ALN_BSH_W-1:0] aln_int_ysh_e2 = (|aln_int_rsh_e2[RDQ_EXP_W-1:ALN_BSH_W]) ?
      {ALN_BSH_W{1'b1}} : aln_int_rsh_e2[ALN_BSH_W-1:0];

  // From an integer: the magnitude and its leading zeros, normalized in E3
  localparam integer ALN_INT_CNT_W = 7;
  localparam integer ALN_INT_TOP = RDQ_B128_BIAS + ALN_INT_W - 1;
  wire aln_fromint_op_e2 = aln_b128_e2 &
      ((iss_opcode_e2 == RDQ_OP_CVTSF) | (iss_opcode_e2 == RDQ_OP_CVTUF));
  wire aln_host_neg_e2 = (iss_opcode_e2 == RDQ_OP_CVTSF) & iss_host_e2[ALN_INT_W-1];
  wire [ALN_INT_W-1:0] aln_host_mag_e2 = aln_host_neg_e2 ? -iss_host_e2 : iss_host_e2;

  // The count runs on the ones' complement beside the negation, not after
  // it. Only a negative power of two gains a leading digit from the +1.
  wire [ALN_INT_W-1:0] aln_host_inv_e2 = iss_host_e2 ^ {ALN_INT_W{aln_host_neg_e2}};
  wire aln_host_pow_e2 = aln_host_neg_e2 &
      ~|(iss_host_e2[ALN_INT_W-2:0] & ~iss_host_e2[ALN_INT_W-1:1]);
  wire [ALN_INT_CNT_W-1:0] aln_host_inv_lzc_e2;
  wire aln_host_inv_zero_e2;

  rdq_lzc #(
      .WIDTH  (ALN_INT_W),
      .COUNT_W(ALN_INT_CNT_W)
  ) u_host_lzc (
      .data (aln_host_inv_e2),
      .count(aln_host_inv_lzc_e2),
      .zero (aln_host_inv_zero_e2)
  );

  wire [ALN_DSH_W-1:0] aln_host_lzc_e2 = aln_host_inv_lzc_e2[ALN_DSH_W-1:0] -
      {{(ALN_DSH_W - 1) {1'b0}}, aln_host_pow_e2};
  wire aln_host_zero_e2 = aln_host_inv_zero_e2 & ~aln_host_neg_e2;
  wire [RDQ_EXP_W-1:0] aln_host_top_e2 = ALN_INT_TOP[RDQ_EXP_W-1:0] +
      {{(RDQ_EXP_W - 1) {1'b0}}, aln_host_pow_e2};
  wire [RDQ_EXP_W-1:0] aln_host_field_e2 = aln_host_zero_e2 ? {RDQ_EXP_W{1'b0}} :
      aln_host_top_e2 - {{(RDQ_EXP_W - ALN_INT_CNT_W) {1'b0}}, aln_host_inv_lzc_e2};

  // Binary round to integral: the operand keeps its frame and the subnormal
  // position of the adder is moved onto its units bit, so the window exponent
  // is chosen to make that position 142 - (e - bias). Below 1 the operand is
  // first shifted right to put its units bit at 142, and from 2^112 up it is
  // integral and passes through.
  localparam integer ALN_RINT_ONE = RDQ_B128_BIAS;
  localparam integer ALN_RINT_WHOLE = RDQ_B128_BIAS + RDQ_BSIG_W - 1;
  localparam integer ALN_RINT_OFF = RDQ_B128_BIAS + ALN_BIN_TOP - (1 - RDQ_B128_BIAS - (RDQ_BSIG_W - 1));
  wire aln_brint_op_e2 = aln_b128_e2 &
      ((iss_opcode_e2 == RDQ_OP_RINT) | (iss_opcode_e2 == RDQ_OP_RINTX));
  wire aln_rint_whole_e2 = (op0_exp_e2 >= ALN_RINT_WHOLE[RDQ_EXP_W-1:0]) | aln_zero0_e2;
  wire aln_rint_small_e2 = op0_exp_e2 < ALN_RINT_ONE[RDQ_EXP_W-1:0];
  wire [RDQ_EXP_W-1:0] aln_rint_top_e2 = aln_rint_small_e2 ? ALN_RINT_ONE[RDQ_EXP_W-1:0] :
      op0_exp_e2;
  wire [RDQ_EXP_W-1:0] aln_rint_rsh_e2 = aln_rint_top_e2 - op0_exp_e2;
  wire [ALN_BSH_W-1:0] aln_rint_ysh_e2 = (|aln_rint_rsh_e2[RDQ_EXP_W-1:ALN_BSH_W]) ?
      {ALN_BSH_W{1'b1}} : aln_rint_rsh_e2[ALN_BSH_W-1:0];
  wire [RDQ_EXP_W-1:0] aln_rint_exp_e2 = aln_rint_top_e2 - ALN_RINT_OFF[RDQ_EXP_W-1:0];
  wire aln_brint_place_e2 = aln_brint_op_e2 & ~aln_rint_whole_e2 & ~aln_nan0_e2 & ~aln_inf0_e2;
  wire aln_brint_pass_e2 = aln_brint_op_e2 & aln_rint_whole_e2 & ~aln_nan0_e2 & ~aln_inf0_e2;

  // Narrowing to binary64: the significand goes right by 60 bits, so the
  // binary64 unit lands on bit 30 where the adder rounds. The window exponent
  // keeps the binary128 offset, and the adder and rounder allow for the 60
  // bits. Far below the binary64 subnormals the shift grows, which keeps the
  // subnormal round position inside the window.
  localparam integer ALN_B64_SIG_BITS = 53;
  localparam integer ALN_NARROW_BSH = RDQ_BSIG_W - ALN_B64_SIG_BITS;
  localparam integer ALN_B64_LMIN = 1 - RDQ_B64_BIAS - (ALN_B64_SIG_BITS - 1) - ALN_NARROW_BSH;
  localparam integer ALN_B64_FLOOR = ALN_OFF_B128 + ALN_B64_LMIN - (RDQ_WIN_W - 1);
  wire aln_cvtn_b64_e2 = aln_b128_e2 & (iss_opcode_e2 == RDQ_OP_CVTN);
  wire [RDQ_EXP_W-1:0] aln_narrow_top_e2 = (op0_exp_e2 < ALN_B64_FLOOR[RDQ_EXP_W-1:0]) ?
      ALN_B64_FLOOR[RDQ_EXP_W-1:0] : op0_exp_e2;
  wire [RDQ_EXP_W-1:0] aln_narrow_rsh_e2 = aln_narrow_top_e2 - op0_exp_e2 + ALN_NARROW_BSH[RDQ_EXP_W-1:0];
  wire [ALN_BSH_W-1:0] aln_narrow_ysh_e2 = (|aln_narrow_rsh_e2[RDQ_EXP_W-1:ALN_BSH_W]) ?
      {ALN_BSH_W{1'b1}} : aln_narrow_rsh_e2[ALN_BSH_W-1:0];
  wire [RDQ_EXP_W-1:0] aln_narrow_exp_e2 = aln_narrow_top_e2 - ALN_OFF_B128[RDQ_EXP_W-1:0];

  // ---------------------------------------------------------------------------
  // Special results of the target operations
  // ---------------------------------------------------------------------------
  reg aln_tspec_e2;
  reg [ALN_CLS_W-1:0] aln_tspec_class_e2;
  reg aln_tspec_sign_e2;
  reg aln_tspec_nan_e2;
  reg aln_tpay_from_y_e2;
  reg aln_tinvalid_e2;
  reg aln_tdz_e2;

  always @* begin
    aln_tspec_e2       = 1'b0;
    aln_tspec_class_e2 = RDQ_CL_QNAN;
    aln_tspec_sign_e2  = 1'b0;
    aln_tspec_nan_e2   = 1'b0;
    aln_tpay_from_y_e2 = 1'b0;
    aln_tinvalid_e2    = 1'b0;
    aln_tdz_e2         = 1'b0;
    // A conversion from the host operand reads no register.
    if (aln_fromint_op_e2) begin
      aln_tspec_e2 = 1'b0;
    end else if (aln_toint_op_e2 & aln_int_huge_e2) begin
      aln_tspec_e2       = 1'b1;
      aln_tspec_class_e2 = RDQ_CL_INF;
      aln_tspec_sign_e2  = op0_sign_e2;
    end else if (aln_quant_op_e2) begin
      if (aln_nan0_e2 | aln_nan1_e2) begin
        aln_tspec_e2       = 1'b1;
        aln_tspec_sign_e2  = aln_spec_sign_e2;
        aln_tspec_nan_e2   = 1'b1;
        aln_tpay_from_y_e2 = aln_spec_nan_op1_e2;
        aln_tinvalid_e2    = aln_spec_invalid_e2;
      end else if (aln_inf0_e2 & aln_inf1_e2) begin
        aln_tspec_e2       = 1'b1;
        aln_tspec_class_e2 = RDQ_CL_INF;
        aln_tspec_sign_e2  = op0_sign_e2;
      end else if (aln_inf0_e2 | aln_inf1_e2 | aln_tover_e2) begin
        aln_tspec_e2    = 1'b1;
        aln_tinvalid_e2 = 1'b1;
      end
    end else if (aln_nan0_e2) begin
      aln_tspec_e2      = 1'b1;
      aln_tspec_sign_e2 = aln_dec_e2 & op0_sign_e2;
      aln_tspec_nan_e2  = aln_dec_e2;
      aln_tinvalid_e2   = aln_snan0_e2;
    end else if (aln_inf0_e2 | (aln_logb_op_e2 & aln_zero0_e2)) begin
      aln_tspec_e2       = 1'b1;
      aln_tspec_class_e2 = RDQ_CL_INF;
      aln_tspec_sign_e2  = aln_logb_op_e2 ? aln_zero0_e2 : op0_sign_e2;
      aln_tdz_e2         = aln_logb_op_e2 & aln_zero0_e2;
    end
  end

  // Exponent fields of the operands as a result would carry them: biased q,
  // or the binary field with 0 for subnormals and zero.
  wire aln_bin_tiny0_e2 = (op0_class_e2 == RDQ_CL_SUB) | (op0_class_e2 == RDQ_CL_ZERO);
  wire aln_bin_tiny1_e2 = (op1_class_e2 == RDQ_CL_SUB) | (op1_class_e2 == RDQ_CL_ZERO);
  wire [RDQ_EXP_W-1:0] aln_field0_e2 = aln_fromint_op_e2 ? aln_host_field_e2 :
      aln_cvtw_op_e2 ? aln_wide_field_e2 :
      (~aln_dec_e2 & aln_bin_tiny0_e2) ? {RDQ_EXP_W{1'b0}} : op0_exp_e2;
  wire [RDQ_EXP_W-1:0] aln_field1_e2 = (~aln_dec_e2 & aln_bin_tiny1_e2) ? {RDQ_EXP_W{1'b0}} :
      op1_exp_e2;

  // ---------------------------------------------------------------------------
  // Selected E2 results
  // ---------------------------------------------------------------------------
  // Special results keep operand 0 in X and operand 1 in Y for the payload.
  wire aln_tx_e2 = aln_tspec_e2 | aln_tleft_e2;
  wire aln_ty_e2 = ~aln_tleft_e2 & ~aln_logb_op_e2;
  wire [RDQ_WIN_W-1:0] aln_xwin_sel_e2 = aln_brint_op_e2 ?
      (aln_brint_place_e2 ? {RDQ_WIN_W{1'b0}} : aln_win0_e2) : aln_fromint_op_e2 ?
      {{(RDQ_WIN_W - ALN_INT_W) {1'b0}}, aln_host_mag_e2} :
      (aln_toint_op_e2 | aln_cvtn_b64_e2) ? {RDQ_WIN_W{1'b0}} :
      aln_cvtw_op_e2 ? aln_win0_e2 :
      ~aln_target_op_e2 ? aln_xwin_e2 :
      aln_tx_e2 ? aln_win0_e2 : {RDQ_WIN_W{1'b0}};
  wire [RDQ_WIN_W-1:0] aln_ywin_sel_e2 =
      (aln_toint_op_e2 | aln_brint_place_e2 | aln_cvtn_b64_e2) ? aln_win0_e2 :
      aln_cvtw_op_e2 ? aln_win1_e2 :
      ~aln_target_op_e2 ? aln_ywin_e2 :
      aln_tspec_e2 ? aln_win1_e2 : aln_ty_e2 ? aln_win0_e2 : {RDQ_WIN_W{1'b0}};
  wire [ALN_DSH_W-1:0] aln_xsh_sel_e2 = ~aln_target_op_e2 ? aln_xsh_e2 :
      aln_tleft_e2 ? aln_diff01_e2[ALN_DSH_W-1:0] : {ALN_DSH_W{1'b0}};
  wire [ALN_BSH_W-1:0] aln_ysh_sel_e2 = aln_toint_op_e2 ? aln_int_ysh_e2 :
      aln_brint_op_e2 ? aln_rint_ysh_e2 : aln_cvtn_b64_e2 ? aln_narrow_ysh_e2 :
      ~aln_target_op_e2 ? aln_ysh_e2 :
      aln_tleft_e2 ? {ALN_BSH_W{1'b0}} : {aln_tsh_e2, 2'b00};
  wire [RDQ_EXP_W-1:0] aln_exp_sel_e2 = aln_toint_op_e2 ? {RDQ_EXP_W{1'b0}} :
      aln_brint_op_e2 ? aln_rint_exp_e2 : aln_cvtn_b64_e2 ? aln_narrow_exp_e2 :
      ~aln_target_op_e2 ? aln_exp_e2 :
      aln_logb_op_e2 ? -ALN_DEC_LOW[RDQ_EXP_W-1:0] : aln_texp_e2;
  wire [RDQ_EXP_W-1:0] aln_pref_sel_e2 = aln_target_op_e2 ? aln_tpref_e2 :
      (aln_toint_op_e2 | aln_cvtn_b64_e2) ? {RDQ_EXP_W{1'b0}} : aln_brint_op_e2 ? aln_rint_top_e2 :
      aln_pref_e2;
  wire [ALN_RSH_W-1:0] aln_rsh_sel_e2 = aln_toint_op_e2 ? aln_int_ysh_e2 :
      aln_brint_op_e2 ? aln_rint_ysh_e2 : aln_cvtn_b64_e2 ? aln_narrow_ysh_e2 :
      aln_target_op_e2 ? {ALN_RSH_W{1'b0}} : aln_rsh_e2;
  wire aln_sub_sel_e2 = ~aln_target_op_e2 & ~aln_toint_op_e2 & ~aln_brint_op_e2 &
      ~aln_cvtn_b64_e2 & aln_sub_e2;
  wire aln_sign_sel_e2 = (aln_toint_op_e2 | aln_brint_op_e2 | aln_cvtn_b64_e2) ? op0_sign_e2 : ~aln_target_op_e2 ? aln_sign_e2 :
      aln_logb_op_e2 ? aln_logb_neg_e2 : op0_sign_e2;

  wire aln_own_spec_e2 = aln_target_op_e2 | aln_cvtw_op_e2 | aln_toint_op_e2 | aln_fromint_op_e2 |
      aln_brint_op_e2 | aln_cvtn_b64_e2;
  wire aln_spec_sel_e2 = aln_own_spec_e2 & ~aln_fromint_op_e2 ? aln_tspec_e2 :
      ~aln_own_spec_e2 & aln_spec_e2;
  wire [ALN_CLS_W-1:0] aln_spec_class_sel_e2 = aln_own_spec_e2 ? aln_tspec_class_e2 :
      aln_spec_class_e2;
  wire aln_spec_sign_sel_e2 = aln_own_spec_e2 ? aln_tspec_sign_e2 : aln_spec_sign_e2;
  wire aln_spec_nan_sel_e2 = aln_own_spec_e2 ? aln_tspec_nan_e2 : aln_spec_nan_e2;
  wire aln_pay_from_y_sel_e2 = aln_own_spec_e2 ? aln_tpay_from_y_e2 : aln_pay_from_y_e2;
  wire aln_invalid_sel_e2 = aln_own_spec_e2 ? aln_tinvalid_e2 : aln_spec_invalid_e2;

  // ---------------------------------------------------------------------------
  // E2 to E3 registers
  // ---------------------------------------------------------------------------
  // Only valid operations load, to save power. Spec and flags are qualified
  // once, with the E3 valid, when they leave the unit.
  always @(posedge clk) begin
    if (iss_valid_e2) begin
      aln_spec_e3 <= aln_spec_sel_e2;
      aln_invalid_e3 <= aln_invalid_sel_e2;
      aln_xwin_e3 <= aln_xwin_sel_e2;
      aln_ywin_e3 <= aln_ywin_sel_e2;
      aln_xsh_e3 <= aln_xsh_sel_e2;
      aln_ysh_e3 <= aln_ysh_sel_e2;
      aln_exp_e3 <= aln_exp_sel_e2;
      aln_pref_e3 <= aln_pref_sel_e2;
      aln_rsh_e3 <= aln_rsh_sel_e2;
      aln_sub_e3 <= aln_sub_sel_e2;
      aln_sign_e3 <= aln_sign_sel_e2;
      aln_spec_class_e3 <= aln_spec_class_sel_e2;
      aln_spec_sign_e3 <= aln_spec_sign_sel_e2;
      aln_spec_nan_e3 <= aln_spec_nan_sel_e2;
      aln_pay_from_y_e3 <= aln_pay_from_y_sel_e2;
      aln_swap_e3 <= aln_swap_e2 & ~aln_cvtw_op_e2 & ~aln_fromint_op_e2 & ~aln_brint_op_e2;
      aln_cvtw_e3 <= aln_cvtw_op_e2;
      aln_cvtn_e3 <= aln_cvtn_op_e2;
      aln_cvtn_d32_e3 <= aln_cvtn_d32_e2;
      aln_lzc0_e3 <= aln_fromint_op_e2 ? aln_host_lzc_e2 : op0_lzc_e2[ALN_DSH_W-1:0];
      aln_fromint_e3 <= aln_fromint_op_e2;
      aln_bpass_e3 <= aln_brint_pass_e2;
      aln_dec_e3 <= aln_dec_e2;
      aln_cmpq_op_e3 <= aln_cmpq_op_e2;
      aln_cmps_op_e3 <= aln_cmps_op_e2;
      aln_min_op_e3 <= aln_min_op_e2;
      aln_minmax_op_e3 <= aln_min_op_e2 | aln_max_op_e2;
      aln_host_op_e3 <= aln_host_op_e2;
      aln_code_e3 <= aln_code_e2;
      aln_op0_sign_e3 <= aln_fromint_op_e2 ? aln_host_neg_e2 : op0_sign_e2;
      aln_op1_sign_e3 <= op1_sign_e2;
      aln_op0_class_e3  <= ~aln_fromint_op_e2 ? op0_class_e2 :
          aln_host_zero_e2 ? RDQ_CL_ZERO : RDQ_CL_NORM;
      aln_op1_class_e3 <= op1_class_e2;
      aln_field0_e3 <= aln_field0_e2;
      aln_field1_e3 <= aln_field1_e2;
      aln_q0_lt_e3 <= aln_swap_e2;
      aln_q0_eq_e3 <= aln_q0_eq_e2;
      aln_dz_e3 <= aln_target_op_e2 & aln_tdz_e2;
      aln_logb_e3 <= aln_target_op_e2 & aln_logb_op_e2;
      aln_logb_abs_e3 <= aln_logb_abs_e2;
    end
  end

endmodule
