// ============================================================================
// rdq_aln_e3.v : shifters, compare and special bundle, E3
// ============================================================================
module rdq_aln_e3 (
    clk,
    rst_n,
    iss_valid_e3,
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
    aln_logb_abs_e3,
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

  input wire iss_valid_e3;

  input wire [RDQ_WIN_W-1:0] aln_xwin_e3;
  input wire [RDQ_WIN_W-1:0] aln_ywin_e3;
  input wire [ALN_DSH_W-1:0] aln_xsh_e3;
  input wire [ALN_BSH_W-1:0] aln_ysh_e3;
  input wire [RDQ_EXP_W-1:0] aln_exp_e3;
  input wire [RDQ_EXP_W-1:0] aln_pref_e3;
  input wire [ALN_RSH_W-1:0] aln_rsh_e3;
  input wire aln_sub_e3;
  input wire aln_sign_e3;
  input wire aln_spec_e3;
  input wire [ALN_CLS_W-1:0] aln_spec_class_e3;
  input wire aln_spec_sign_e3;
  input wire aln_spec_nan_e3;
  input wire aln_pay_from_y_e3;
  input wire aln_invalid_e3;
  input wire aln_swap_e3;
  input wire aln_dec_e3;
  input wire aln_cmpq_op_e3;
  input wire aln_cmps_op_e3;
  input wire aln_min_op_e3;
  input wire aln_minmax_op_e3;
  input wire aln_host_op_e3;
  input wire [ALN_CODE_W-1:0] aln_code_e3;
  input wire aln_op0_sign_e3;
  input wire aln_op1_sign_e3;
  input wire [ALN_CLS_W-1:0] aln_op0_class_e3;
  input wire [ALN_CLS_W-1:0] aln_op1_class_e3;
  input wire [RDQ_EXP_W-1:0] aln_field0_e3;
  input wire [RDQ_EXP_W-1:0] aln_field1_e3;
  input wire aln_q0_lt_e3;
  input wire aln_q0_eq_e3;
  input wire aln_dz_e3;
  input wire aln_cvtw_e3;
  input wire aln_cvtn_e3;
  input wire aln_cvtn_d32_e3;
  input wire aln_fromint_e3;
  input wire aln_bpass_e3;
  input wire [ALN_DSH_W-1:0] aln_lzc0_e3;
  input wire aln_logb_e3;
  input wire [ALN_LOGB_W-1:0] aln_logb_abs_e3;

  output reg [RDQ_WIN_W-1:0] aln_x_e4;
  output reg [RDQ_WIN_W-1:0] aln_y_e4;
  output reg aln_sticky_e4;
  output reg aln_sub_e4;
  output reg aln_sign_e4;
  output reg [RDQ_EXP_W-1:0] aln_exp_e4;
  output reg [RDQ_EXP_W-1:0] aln_pref_e4;
  output reg [ALN_RSH_W-1:0] aln_rsh_e4;
  output reg aln_spec_e4;
  output reg [ALN_CLS_W-1:0] aln_spec_class_e4;
  output reg aln_spec_sign_e4;
  output reg [RDQ_COEF_W-1:0] aln_spec_pay_e4;
  output reg [RDQ_FLAG_W-1:0] aln_spec_flags_e4;

  // ---------------------------------------------------------------------------
  // Shifters
  // ---------------------------------------------------------------------------
  wire [RDQ_WIN_W-1:0] aln_xshift_e3;
  wire [RDQ_WIN_W-1:0] aln_yshift_e3;
  wire aln_sticky_e3;

  rdq_aln_shl u_shl (
      .win_e3    (aln_xwin_e3),
      .digits_e3 (aln_xsh_e3),
      .shifted_e3(aln_xshift_e3)
  );

  rdq_aln_shr u_shr (
      .win_e3    (aln_ywin_e3),
      .bits_e3   (aln_ysh_e3),
      .shifted_e3(aln_yshift_e3),
      .sticky_e3 (aln_sticky_e3)
  );

  // ---------------------------------------------------------------------------
  // NaN payload
  // ---------------------------------------------------------------------------
  // A narrowed NaN keeps its payload only when it fits in P - 1 digits of
  // the narrower format.
  localparam integer ALN_PAY64_W = 4 * (RDQ_DIG16 - 1);
  localparam integer ALN_PAY32_W = 4 * (RDQ_DIG7 - 1);
  wire [RDQ_COEF_W-1:0] aln_pay_win_e3 = aln_pay_from_y_e3 ?
      aln_ywin_e3[RDQ_WIN_W-1:ALN_DEC_PAD] : aln_xwin_e3[RDQ_WIN_W-1:ALN_DEC_PAD];
  wire aln_pay_cut_e3 = aln_cvtn_e3 & (aln_cvtn_d32_e3 ?
      (|aln_pay_win_e3[RDQ_COEF_W-1:ALN_PAY32_W]) : (|aln_pay_win_e3[RDQ_COEF_W-1:ALN_PAY64_W]));
  wire [RDQ_COEF_W-1:0] aln_pay_e3 = (~aln_spec_nan_e3 | aln_pay_cut_e3) ? {RDQ_COEF_W{1'b0}} :
      aln_pay_win_e3;

  // ---------------------------------------------------------------------------
  // Flags
  // ---------------------------------------------------------------------------
  reg [RDQ_FLAG_W-1:0] aln_flags_e3;

  always @* begin
    aln_flags_e3 = {RDQ_FLAG_W{1'b0}};
    aln_flags_e3[RDQ_FLAG_NV] = iss_valid_e3 & aln_invalid_e3;
    aln_flags_e3[RDQ_FLAG_DZ] = iss_valid_e3 & aln_dz_e3;
  end

  // ---------------------------------------------------------------------------
  // Compare operand classes
  // ---------------------------------------------------------------------------
  wire aln_cmp_snan0_e3 = aln_op0_class_e3 == RDQ_CL_SNAN;
  wire aln_cmp_snan1_e3 = aln_op1_class_e3 == RDQ_CL_SNAN;
  wire aln_cmp_nan0_e3 = aln_cmp_snan0_e3 | (aln_op0_class_e3 == RDQ_CL_QNAN);
  wire aln_cmp_nan1_e3 = aln_cmp_snan1_e3 | (aln_op1_class_e3 == RDQ_CL_QNAN);
  wire aln_cmp_inf0_e3 = aln_op0_class_e3 == RDQ_CL_INF;
  wire aln_cmp_inf1_e3 = aln_op1_class_e3 == RDQ_CL_INF;
  wire aln_cmp_zero0_e3 = aln_op0_class_e3 == RDQ_CL_ZERO;
  wire aln_cmp_zero1_e3 = aln_op1_class_e3 == RDQ_CL_ZERO;

  wire aln_cmp_snan_e3 = aln_cmp_snan0_e3 | aln_cmp_snan1_e3;
  wire aln_cmp_nan_e3 = aln_cmp_nan0_e3 | aln_cmp_nan1_e3;

  // ---------------------------------------------------------------------------
  // Magnitudes
  // ---------------------------------------------------------------------------
  // Y lost only digits below position 0, so a set sticky makes Y larger than
  // an equal window but never reaches the next unit.
  wire aln_cmp_win_gt_e3 = aln_xshift_e3 > aln_yshift_e3;
  wire aln_cmp_win_eq_e3 = aln_xshift_e3 == aln_yshift_e3;
  wire aln_cmp_x_gt_e3 = aln_cmp_win_gt_e3;
  wire aln_cmp_x_lt_e3 = ~aln_cmp_win_gt_e3 & ~(aln_cmp_win_eq_e3 & ~aln_sticky_e3);

  reg  aln_cmp_mag_gt_e3;
  reg  aln_cmp_mag_lt_e3;

  always @* begin
    if (aln_cmp_inf0_e3 | aln_cmp_inf1_e3) begin
      aln_cmp_mag_gt_e3 = aln_cmp_inf0_e3 & ~aln_cmp_inf1_e3;
      aln_cmp_mag_lt_e3 = aln_cmp_inf1_e3 & ~aln_cmp_inf0_e3;
    end else if (aln_swap_e3) begin
      aln_cmp_mag_gt_e3 = aln_cmp_x_lt_e3;
      aln_cmp_mag_lt_e3 = aln_cmp_x_gt_e3;
    end else begin
      aln_cmp_mag_gt_e3 = aln_cmp_x_gt_e3;
      aln_cmp_mag_lt_e3 = aln_cmp_x_lt_e3;
    end
  end

  // ---------------------------------------------------------------------------
  // Signed relation
  // ---------------------------------------------------------------------------
  wire aln_cmp_zeros_e3 = aln_cmp_zero0_e3 & aln_cmp_zero1_e3;
  wire aln_cmp_same_sign_e3 = aln_op0_sign_e3 == aln_op1_sign_e3;
  wire aln_cmp_lt_e3 = ~aln_cmp_zeros_e3 & (aln_cmp_same_sign_e3 ?
      (aln_op0_sign_e3 ? aln_cmp_mag_gt_e3 : aln_cmp_mag_lt_e3) : aln_op0_sign_e3);
  wire aln_cmp_eq_e3 = aln_cmp_zeros_e3 | (aln_cmp_same_sign_e3 & ~aln_cmp_mag_gt_e3 & ~aln_cmp_mag_lt_e3);
  wire aln_cmp_gt_e3 = ~aln_cmp_lt_e3 & ~aln_cmp_eq_e3;

  reg [1:0] aln_cmp_code_e3;

  always @* begin
    if (aln_cmp_nan_e3) aln_cmp_code_e3 = RDQ_CMP_UN;
    else if (aln_cmp_lt_e3) aln_cmp_code_e3 = RDQ_CMP_LT;
    else if (aln_cmp_gt_e3) aln_cmp_code_e3 = RDQ_CMP_GT;
    else aln_cmp_code_e3 = RDQ_CMP_EQ;
  end

  // ---------------------------------------------------------------------------
  // Minimum and maximum
  // ---------------------------------------------------------------------------
  // Equal values are ordered by totalOrder: the negative zero first, then
  // for positive values the smaller exponent, for negative the larger.
  wire aln_cmp_first0_e3 = ~aln_cmp_same_sign_e3 ? aln_op0_sign_e3 :
      (aln_op0_sign_e3 ? ~aln_q0_lt_e3 : (aln_q0_lt_e3 | aln_q0_eq_e3));
  wire aln_cmp_take0_e3 = aln_min_op_e3 ? (aln_cmp_lt_e3 | (aln_cmp_eq_e3 & aln_cmp_first0_e3)) :
      (aln_cmp_gt_e3 | (aln_cmp_eq_e3 & ~aln_cmp_first0_e3));

  // A quiet NaN loses to a number, and two NaNs or a signaling NaN give the
  // NaN result of the add path.
  wire aln_nan_result_e3 = aln_cmp_snan_e3 | (aln_cmp_nan0_e3 & aln_cmp_nan1_e3);
  wire aln_single_e3 = aln_cvtw_e3 | aln_fromint_e3 | aln_bpass_e3;
  wire aln_pick1_e3 = ~aln_single_e3 & (aln_cmp_nan0_e3 | (~aln_cmp_nan1_e3 & ~aln_cmp_take0_e3));

  // The chosen operand leaves as a finite or infinite special result, whose
  // exponent field rides in the preferred exponent.
  wire aln_pass_e3 = (aln_minmax_op_e3 & ~aln_nan_result_e3) | (aln_single_e3 & ~aln_spec_e3);
  wire [RDQ_COEF_W-1:0] aln_pick_field_win_e3 = (aln_pick1_e3 ^ aln_swap_e3) ?
      aln_ywin_e3[RDQ_WIN_W-1:ALN_DEC_PAD] : aln_xwin_e3[RDQ_WIN_W-1:ALN_DEC_PAD];
  wire [ALN_CLS_W-1:0] aln_pick_class_e3 = aln_pick1_e3 ? aln_op1_class_e3 : aln_op0_class_e3;
  wire aln_pick_sign_e3 = aln_pick1_e3 ? aln_op1_sign_e3 : aln_op0_sign_e3;
  wire [RDQ_EXP_W-1:0] aln_pick_field_e3 = aln_pick1_e3 ? aln_field1_e3 : aln_field0_e3;

  reg [ALN_CLS_W-1:0] aln_pass_class_e3;

  always @* begin
    case (aln_pick_class_e3)
      RDQ_CL_ZERO: aln_pass_class_e3 = RDQ_CL_ZERO;
      RDQ_CL_INF:  aln_pass_class_e3 = RDQ_CL_INF;
      default:     aln_pass_class_e3 = RDQ_CL_NORM;
    endcase
  end

  // A binary64 significand, normalized and placed as binary128
  localparam integer ALN_B64_SIG_W = 53;
  localparam integer ALN_B64_LOW = RDQ_BSIG_W - ALN_B64_SIG_W;
  wire [ALN_B64_SIG_W-1:0] aln_b64_sig_e3 = aln_pick_field_win_e3[ALN_BIN_PAD-ALN_DEC_PAD+:ALN_B64_SIG_W];
  wire [ALN_B64_SIG_W-1:0] aln_b64_norm_e3 = aln_b64_sig_e3 << aln_lzc0_e3;

  wire [ALN_INT_W-1:0] aln_int_norm_e3 = aln_xwin_e3[ALN_INT_W-1:0] << aln_lzc0_e3;
  localparam integer ALN_INT_LOW = RDQ_BSIG_W - ALN_INT_W;

  wire [RDQ_COEF_W-1:0] aln_pick_coef_e3 = aln_fromint_e3 ?
      {{(RDQ_COEF_W - RDQ_BSIG_W) {1'b0}}, aln_int_norm_e3, {ALN_INT_LOW{1'b0}}} :
      aln_dec_e3 ? aln_pick_field_win_e3 :
      aln_cvtw_e3 ? {{(RDQ_COEF_W - RDQ_BSIG_W) {1'b0}}, aln_b64_norm_e3, {ALN_B64_LOW{1'b0}}} :
      {{(RDQ_COEF_W - RDQ_BSIG_W) {1'b0}},
       aln_pick_field_win_e3[ALN_BIN_TOP-ALN_DEC_PAD:ALN_BIN_PAD-ALN_DEC_PAD]};

  wire [ALN_CODE_W-1:0] aln_host_code_e3 = (aln_cmpq_op_e3 | aln_cmps_op_e3) ?
      {{(ALN_CODE_W - 2) {1'b0}}, aln_cmp_code_e3} : aln_code_e3;

  // ---------------------------------------------------------------------------
  // logB integer in BCD
  // ---------------------------------------------------------------------------
  reg [4*ALN_LOGB_DIG-1:0] aln_logb_bcd_e3;
  integer aln_step;
  integer aln_digit;

  // Shift-and-add-3 conversion, unrolled
  always @* begin
    aln_logb_bcd_e3 = {4 * ALN_LOGB_DIG{1'b0}};
    for (aln_step = ALN_LOGB_W - 1; aln_step >= 0; aln_step = aln_step - 1) begin
      for (aln_digit = 0; aln_digit < ALN_LOGB_DIG; aln_digit = aln_digit + 1) begin
        if (aln_logb_bcd_e3[4*aln_digit+:4] >= 4'd5)
          aln_logb_bcd_e3[4*aln_digit+:4] = aln_logb_bcd_e3[4*aln_digit+:4] + 4'd3;
      end
      aln_logb_bcd_e3 = {aln_logb_bcd_e3[4*ALN_LOGB_DIG-2:0], aln_logb_abs_e3[aln_step]};
    end
  end

  wire [RDQ_WIN_W-1:0] aln_logb_win_e3 = {
    {(RDQ_WIN_W - 4 * ALN_LOGB_DIG - ALN_DEC_PAD) {1'b0}}, aln_logb_bcd_e3, {ALN_DEC_PAD{1'b0}}
  };
  wire [RDQ_WIN_W-1:0] aln_x_out_e3 = aln_logb_e3 ? aln_logb_win_e3 : aln_xshift_e3;

  // ---------------------------------------------------------------------------
  // Special bundle
  // ---------------------------------------------------------------------------
  // Host results travel as a quiet NaN whose payload holds the code.
  wire aln_spec_out_e3 = aln_spec_e3 | aln_host_op_e3 | aln_minmax_op_e3 | aln_single_e3;
  wire [ALN_CLS_W-1:0] aln_spec_class_out_e3 = aln_pass_e3 ? aln_pass_class_e3 :
      aln_host_op_e3 ? RDQ_CL_QNAN : aln_spec_class_e3;
  wire aln_spec_sign_out_e3 = aln_pass_e3 ? aln_pick_sign_e3 : ~aln_host_op_e3 & aln_spec_sign_e3;
  wire [RDQ_COEF_W-1:0] aln_spec_pay_out_e3 = aln_pass_e3 ? aln_pick_coef_e3 :
      aln_host_op_e3 ? {{(RDQ_COEF_W - ALN_CODE_W) {1'b0}}, aln_host_code_e3} : aln_pay_e3;
  wire [RDQ_EXP_W-1:0] aln_pref_out_e3 = aln_pass_e3 ? aln_pick_field_e3 : aln_pref_e3;

  reg [RDQ_FLAG_W-1:0] aln_flags_out_e3;

  always @* begin
    aln_flags_out_e3 = {RDQ_FLAG_W{1'b0}};
    if (aln_cmps_op_e3) aln_flags_out_e3[RDQ_FLAG_NV] = iss_valid_e3 & aln_cmp_nan_e3;
    else if (aln_cmpq_op_e3 | aln_minmax_op_e3)
      aln_flags_out_e3[RDQ_FLAG_NV] = iss_valid_e3 & aln_cmp_snan_e3;
    else if (~aln_host_op_e3) aln_flags_out_e3 = aln_flags_e3;
  end

  // ---------------------------------------------------------------------------
  // E3 to E4 registers
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_spec_e4       <= 1'b0;
      aln_spec_flags_e4 <= {RDQ_FLAG_W{1'b0}};
    end else begin
      aln_spec_e4       <= iss_valid_e3 & aln_spec_out_e3;
      aln_spec_flags_e4 <= aln_flags_out_e3;
    end
  end

  always @(posedge clk) begin
    if (iss_valid_e3) begin
      aln_x_e4          <= aln_x_out_e3;
      aln_y_e4          <= aln_yshift_e3;
      aln_sticky_e4     <= aln_sticky_e3;
      aln_sub_e4        <= aln_sub_e3;
      aln_sign_e4       <= aln_sign_e3;
      aln_exp_e4        <= aln_exp_e3;
      aln_pref_e4       <= aln_pref_out_e3;
      aln_rsh_e4        <= aln_rsh_e3;
      aln_spec_class_e4 <= aln_spec_class_out_e3;
      aln_spec_sign_e4  <= aln_spec_sign_out_e3;
      aln_spec_pay_e4   <= aln_spec_pay_out_e3;
    end
  end

endmodule
