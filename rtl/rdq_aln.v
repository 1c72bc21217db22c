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

  // ---------------------------------------------------------------------------
  // Widths and window placement
  // ---------------------------------------------------------------------------
  localparam integer ALN_CLS_W = 3;
  localparam integer ALN_RSH_W = 8;
  localparam integer ALN_DSH_W = 6;
  localparam integer ALN_BSH_W = 8;
  localparam integer ALN_DIF_W = RDQ_EXP_W + 2;
  localparam integer ALN_DIG_BITS = 4;

  // Decimal digit 0 goes to window position 2, above guard and round.
  localparam integer ALN_DEC_LOW = 2;
  localparam integer ALN_DEC_PAD = ALN_DEC_LOW * ALN_DIG_BITS;

  // Binary128 significand spans window bits 142 to 30.
  localparam integer ALN_BIN_PAD = 30;
  localparam integer ALN_BIN_TOP = ALN_BIN_PAD + RDQ_BSIG_W - 1;

  // Exponent of window position 0 relative to the biased operand exponent
  localparam integer ALN_OFF_D64 = RDQ_D64_BIAS + ALN_DEC_LOW;
  localparam integer ALN_OFF_D128 = RDQ_D128_BIAS + ALN_DEC_LOW;
  localparam integer ALN_OFF_B128 = RDQ_B128_BIAS + ALN_BIN_TOP;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire iss_valid_e2;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e2;
  input wire [RDQ_FMT_W-1:0] iss_format_e2;
  input wire iss_valid_e3;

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

  // ===========================================================================
  // E2
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Format and operation
  // ---------------------------------------------------------------------------
  wire aln_dec_e2 = (iss_format_e2 == RDQ_FMT_D64) | (iss_format_e2 == RDQ_FMT_D128);
  wire aln_sub_op_e2 = (iss_opcode_e2 == RDQ_OP_SUB);

  reg [RDQ_EXP_W-1:0] aln_bias_e2;
  reg [RDQ_EXP_W-1:0] aln_off_e2;

  always @* begin
    case (iss_format_e2)
      RDQ_FMT_D64: begin
        aln_bias_e2 = RDQ_D64_BIAS[RDQ_EXP_W-1:0];
        aln_off_e2  = ALN_OFF_D64[RDQ_EXP_W-1:0];
      end
      RDQ_FMT_D128: begin
        aln_bias_e2 = RDQ_D128_BIAS[RDQ_EXP_W-1:0];
        aln_off_e2  = ALN_OFF_D128[RDQ_EXP_W-1:0];
      end
      default: begin
        aln_bias_e2 = RDQ_B128_BIAS[RDQ_EXP_W-1:0];
        aln_off_e2  = ALN_OFF_B128[RDQ_EXP_W-1:0];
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
  wire [RDQ_EXP_W-1:0] aln_dist_e2 = aln_swap_e2 ? aln_diff10_e2[RDQ_EXP_W-1:0]
                                                 : aln_diff01_e2[RDQ_EXP_W-1:0];
  wire aln_fit_e2 = aln_swap_e2 ? aln_over1_e2[ALN_DIF_W-1] : aln_over0_e2[ALN_DIF_W-1];
  wire [RDQ_EXP_W-1:0] aln_over_e2 = aln_swap_e2 ? aln_over1_e2[RDQ_EXP_W-1:0]
                                                 : aln_over0_e2[RDQ_EXP_W-1:0];
  wire [ALN_DSH_W-1:0] aln_lzcx_e2 = aln_swap_e2 ? op1_lzc_e2[ALN_DSH_W-1:0]
                                                 : op0_lzc_e2[ALN_DSH_W-1:0];
  wire aln_xzero_e2 = aln_swap_e2 ? (op1_class_e2 == RDQ_CL_ZERO) : (op0_class_e2 == RDQ_CL_ZERO);

  // A zero X, or one with room for the whole difference, takes all of it.
  wire aln_keep_y_e2 = aln_xzero_e2 | aln_fit_e2;

  // ---------------------------------------------------------------------------
  // Shift amounts
  // ---------------------------------------------------------------------------
  wire [ALN_DSH_W-1:0] aln_xsh_e2 = ~aln_dec_e2 ? {ALN_DSH_W{1'b0}}
                                  : aln_fit_e2 ? aln_dist_e2[ALN_DSH_W-1:0]
                                  : aln_lzcx_e2;

  wire [RDQ_EXP_W-1:0] aln_rfull_e2 = ~aln_dec_e2 ? aln_dist_e2
                                    : aln_keep_y_e2 ? {RDQ_EXP_W{1'b0}}
                                    : aln_over_e2;

  wire [ALN_RSH_W-1:0] aln_rsh_e2 = (|aln_rfull_e2[RDQ_EXP_W-1:ALN_RSH_W]) ? {ALN_RSH_W{1'b1}}
                                                                           : aln_rfull_e2[ALN_RSH_W-1:0];

  // Digit shifts of 64 and up clear the window just as 36 would.
  wire [ALN_DSH_W-1:0] aln_rdig_e2 = (|aln_rfull_e2[RDQ_EXP_W-1:ALN_DSH_W]) ? {ALN_DSH_W{1'b1}}
                                                                           : aln_rfull_e2[ALN_DSH_W-1:0];

  wire [ALN_BSH_W-1:0] aln_ysh_e2 = aln_dec_e2 ? {aln_rdig_e2, 2'b00} : aln_rsh_e2;

  // ---------------------------------------------------------------------------
  // Exponents
  // ---------------------------------------------------------------------------
  wire [RDQ_EXP_W-1:0] aln_pos0_e2 = op0_exp_e2 - aln_off_e2;
  wire [RDQ_EXP_W-1:0] aln_pos1_e2 = op1_exp_e2 - aln_off_e2;
  wire [RDQ_EXP_W-1:0] aln_posl0_e2 = aln_pos0_e2 - {{(RDQ_EXP_W - RDQ_LZC_W) {1'b0}}, op0_lzc_e2};
  wire [RDQ_EXP_W-1:0] aln_posl1_e2 = aln_pos1_e2 - {{(RDQ_EXP_W - RDQ_LZC_W) {1'b0}}, op1_lzc_e2};

  reg [RDQ_EXP_W-1:0] aln_exp_e2;

  always @* begin
    if (~aln_dec_e2) begin
      aln_exp_e2 = aln_swap_e2 ? aln_pos1_e2 : aln_pos0_e2;
    end else if (aln_keep_y_e2) begin
      aln_exp_e2 = aln_swap_e2 ? aln_pos0_e2 : aln_pos1_e2;
    end else begin
      aln_exp_e2 = aln_swap_e2 ? aln_posl1_e2 : aln_posl0_e2;
    end
  end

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

  // ===========================================================================
  // E2 to E3 registers
  // ===========================================================================
  reg [RDQ_WIN_W-1:0] aln_xwin_e3;
  reg [RDQ_WIN_W-1:0] aln_ywin_e3;
  reg [ALN_DSH_W-1:0] aln_xsh_e3;
  reg [ALN_BSH_W-1:0] aln_ysh_e3;
  reg [RDQ_EXP_W-1:0] aln_exp_e3;
  reg [RDQ_EXP_W-1:0] aln_pref_e3;
  reg [ALN_RSH_W-1:0] aln_rsh_e3;
  reg aln_sub_e3;
  reg aln_sign_e3;
  reg aln_spec_e3;
  reg [ALN_CLS_W-1:0] aln_spec_class_e3;
  reg aln_spec_sign_e3;
  reg aln_spec_nan_e3;
  reg aln_pay_from_y_e3;
  reg aln_invalid_e3;

  // Only valid operations load, to save power. Spec and flags are qualified
  // once, with the E3 valid, when they leave the unit.
  always @(posedge clk) begin
    if (iss_valid_e2) begin
      aln_spec_e3       <= aln_spec_e2;
      aln_invalid_e3    <= aln_spec_invalid_e2;
      aln_xwin_e3       <= aln_xwin_e2;
      aln_ywin_e3       <= aln_ywin_e2;
      aln_xsh_e3        <= aln_xsh_e2;
      aln_ysh_e3        <= aln_ysh_e2;
      aln_exp_e3        <= aln_exp_e2;
      aln_pref_e3       <= aln_pref_e2;
      aln_rsh_e3        <= aln_rsh_e2;
      aln_sub_e3        <= aln_sub_e2;
      aln_sign_e3       <= aln_sign_e2;
      aln_spec_class_e3 <= aln_spec_class_e2;
      aln_spec_sign_e3  <= aln_spec_sign_e2;
      aln_spec_nan_e3   <= aln_spec_nan_e2;
      aln_pay_from_y_e3 <= aln_pay_from_y_e2;
    end
  end

  // ===========================================================================
  // E3
  // ===========================================================================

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
  wire [RDQ_COEF_W-1:0] aln_pay_e3 = ~aln_spec_nan_e3 ? {RDQ_COEF_W{1'b0}}
                                   : aln_pay_from_y_e3 ? aln_ywin_e3[RDQ_WIN_W-1:ALN_DEC_PAD]
                                   : aln_xwin_e3[RDQ_WIN_W-1:ALN_DEC_PAD];

  // ---------------------------------------------------------------------------
  // Flags
  // ---------------------------------------------------------------------------
  reg [RDQ_FLAG_W-1:0] aln_flags_e3;

  always @* begin
    aln_flags_e3 = {RDQ_FLAG_W{1'b0}};
    aln_flags_e3[RDQ_FLAG_NV] = iss_valid_e3 & aln_invalid_e3;
  end

  // ===========================================================================
  // E3 to E4 registers
  // ===========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aln_spec_e4       <= 1'b0;
      aln_spec_flags_e4 <= {RDQ_FLAG_W{1'b0}};
    end else begin
      aln_spec_e4       <= iss_valid_e3 & aln_spec_e3;
      aln_spec_flags_e4 <= aln_flags_e3;
    end
  end

  always @(posedge clk) begin
    if (iss_valid_e3) begin
      aln_x_e4          <= aln_xshift_e3;
      aln_y_e4          <= aln_yshift_e3;
      aln_sticky_e4     <= aln_sticky_e3;
      aln_sub_e4        <= aln_sub_e3;
      aln_sign_e4       <= aln_sign_e3;
      aln_exp_e4        <= aln_exp_e3;
      aln_pref_e4       <= aln_pref_e3;
      aln_rsh_e4        <= aln_rsh_e3;
      aln_spec_class_e4 <= aln_spec_class_e3;
      aln_spec_sign_e4  <= aln_spec_sign_e3;
      aln_spec_pay_e4   <= aln_pay_e3;
    end
  end

endmodule
