// ============================================================================
// rdq_bmul_cvt.v : decimal and 64-bit integer conversions
// ============================================================================
module rdq_bmul_cvt (
    clk,
    cvt_start_e2,
    cvt_opcode_e2,
    cvt_format_e2,
    cvt_host_e2,
    cvt_sign_e2,
    cvt_class_e2,
    cvt_coef_e2,
    cvt_exp_e2,
    cvt_step,
    cvt_win,
    cvt_sticky,
    cvt_sign,
    cvt_exp,
    cvt_spec,
    cvt_spec_class,
    cvt_spec_sign,
    cvt_spec_flags,
    rst_n,
    iss_flush,
    cvt_done,
    cvt_chk_e6
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer CVT_CLS_W = 3;
  localparam integer CVT_DIG_BITS = 4;
  localparam integer CVT_INT_DIG = 20;
  localparam integer CVT_INT_W = CVT_INT_DIG * CVT_DIG_BITS;
  localparam integer CVT_STEPS = 5;

  // Binary to BCD: E2 converts the top nine magnitude bits, a value below
  // 512 in three digits, and 11 shift-and-add-3 steps per cycle take the
  // other 55
  localparam integer CVT_BITS_PER_STEP = 11;
  localparam integer CVT_MAG_W = CVT_BITS_PER_STEP * CVT_STEPS;
  localparam integer CVT_PRE_W = RDQ_HOST_W - CVT_MAG_W;
  localparam integer CVT_PRE_TOP = RDQ_HOST_W - 1;
  localparam integer CVT_PRE_DIG = 3;
  localparam integer CVT_PRE_BCD_W = CVT_PRE_DIG * CVT_DIG_BITS;

  // BCD to binary: 4 digits per cycle over 20 digits. The accumulator
  // holds up to 10^20 - 1.
  localparam integer CVT_ACC_W = 67;
  localparam integer CVT_LIMIT_W = 65;
  localparam integer CVT_QUAD_W = 14;
  localparam [CVT_QUAD_W-1:0] CVT_TEN = 14'd10;
  localparam [CVT_QUAD_W-1:0] CVT_HUNDRED = 14'd100;
  localparam [CVT_QUAD_W-1:0] CVT_THOUSAND = 14'd1000;

  // Digit shifter: the coefficient with 35 fraction digits below it moves
  // left by q + 35 digits (0 to 55), so the units digit lands at digit 70
  localparam integer CVT_FRAC_DIG = 35;
  localparam integer CVT_SHIFT_MAX = 55;
  localparam integer CVT_SHIFT_W = 6;
  localparam integer CVT_SRC_DIG = RDQ_DIG34 + CVT_FRAC_DIG;
  localparam integer CVT_SCALE_DIG = CVT_SRC_DIG + CVT_SHIFT_MAX;
  localparam integer CVT_SCALE_W = CVT_SCALE_DIG * CVT_DIG_BITS;
  localparam integer CVT_UNITS = 2 * CVT_FRAC_DIG;
  localparam integer CVT_UNITS_BIT = CVT_UNITS * CVT_DIG_BITS;
  localparam integer CVT_HIGH_BIT = (CVT_UNITS + CVT_INT_DIG) * CVT_DIG_BITS;
  localparam integer CVT_FIRST_BIT = CVT_UNITS_BIT - CVT_DIG_BITS;

  localparam integer CVT_WIDE_W = 18;
  localparam signed [CVT_WIDE_W-1:0] CVT_BIAS128 = RDQ_D128_BIAS[CVT_WIDE_W-1:0];
  localparam signed [CVT_WIDE_W-1:0] CVT_BIAS64 = RDQ_D64_BIAS[CVT_WIDE_W-1:0];
  localparam signed [CVT_WIDE_W-1:0] CVT_FRAC_S = CVT_FRAC_DIG[CVT_WIDE_W-1:0];
  localparam signed [CVT_WIDE_W-1:0] CVT_SHIFT_MAX_S = CVT_SHIFT_MAX[CVT_WIDE_W-1:0];

  // Window places: the decimal units digit at window digit 2, the binary
  // units bit at window bit 30 with the fraction code in bits 29:28
  localparam integer CVT_DEC_LOW = 2 * CVT_DIG_BITS;
  localparam integer CVT_BIN_UNITS = 30;
  localparam integer CVT_CODE_LOW = CVT_BIN_UNITS - 2;
  localparam integer CVT_D64_KEEP = RDQ_DIG16;
  localparam integer CVT_LZD_W = 5;
  localparam integer CVT_DROP_W = 3;
  localparam integer CVT_DROP_MAX = CVT_INT_DIG - CVT_D64_KEEP;
  localparam [CVT_LZD_W-1:0] CVT_DROP_LIMIT = CVT_DROP_MAX[CVT_LZD_W-1:0];
  localparam integer CVT_DEC_EXT_W = CVT_INT_W + CVT_DEC_LOW + CVT_DROP_MAX * CVT_DIG_BITS;
  localparam [RDQ_EXP_W-1:0] CVT_DEC_EXP = -16'sd2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire cvt_start_e2;
  input wire [RDQ_OPC_W-1:0] cvt_opcode_e2;
  input wire [RDQ_FMT_W-1:0] cvt_format_e2;
  input wire [RDQ_HOST_W-1:0] cvt_host_e2;
  input wire cvt_sign_e2;
  input wire [CVT_CLS_W-1:0] cvt_class_e2;
  input wire [RDQ_COEF_W-1:0] cvt_coef_e2;
  input wire [RDQ_EXP_W-1:0] cvt_exp_e2;
  input wire cvt_step;

  output reg [RDQ_WIN_W-1:0] cvt_win;
  output reg cvt_sticky;
  output wire cvt_sign;
  output reg [RDQ_EXP_W-1:0] cvt_exp;
  output reg cvt_spec;
  output reg [CVT_CLS_W-1:0] cvt_spec_class;
  output wire cvt_spec_sign;
  output wire [RDQ_FLAG_W-1:0] cvt_spec_flags;

  input wire rst_n;
  input wire iss_flush;
  input wire cvt_done;
  output wire cvt_chk_e6;

  // ===========================================================================
  // E2: direction, magnitude and digit shift
  // ===========================================================================
  wire cvt_to_dec_e2 = (cvt_opcode_e2 == RDQ_OP_CVTSF) | (cvt_opcode_e2 == RDQ_OP_CVTUF);
  wire cvt_d64_e2 = cvt_format_e2 == RDQ_FMT_D64;

  // ---------------------------------------------------------------------------
  // Integer source
  // ---------------------------------------------------------------------------
  wire cvt_int_neg_e2 = (cvt_opcode_e2 == RDQ_OP_CVTSF) & cvt_host_e2[RDQ_HOST_W-1];
  wire [CVT_MAG_W-1:0] cvt_low_mag_e2 = cvt_int_neg_e2 ? ~cvt_host_e2[CVT_MAG_W-1:0] + 1'b1 :
      cvt_host_e2[CVT_MAG_W-1:0];

  // First shift-and-add-3 steps. The top magnitude bits come from the
  // complement and a zero test of the bits below, so they do not wait on
  // the negate's carry chain.
  wire cvt_low_zero_e2 = ~|cvt_host_e2[CVT_MAG_W-1:0];
  wire [CVT_PRE_W-1:0] cvt_top_neg_e2 = ~cvt_host_e2[CVT_PRE_TOP-:CVT_PRE_W] +
      {{(CVT_PRE_W - 1) {1'b0}}, cvt_low_zero_e2};
  wire [CVT_PRE_W-1:0] cvt_top_mag_e2 = cvt_int_neg_e2 ? cvt_top_neg_e2 :
      cvt_host_e2[CVT_PRE_TOP-:CVT_PRE_W];
  reg [CVT_PRE_BCD_W-1:0] cvt_pre_bcd_e2;
  integer pre_step;
  integer pre_digit;

  always @(*) begin
    cvt_pre_bcd_e2 = {CVT_PRE_BCD_W{1'b0}};
    for (pre_step = CVT_PRE_W - 1; pre_step >= 0; pre_step = pre_step - 1) begin
      for (pre_digit = 0; pre_digit < CVT_PRE_DIG; pre_digit = pre_digit + 1) begin
        if (cvt_pre_bcd_e2[pre_digit*CVT_DIG_BITS+:CVT_DIG_BITS] > 4'd4) begin
          cvt_pre_bcd_e2[pre_digit*CVT_DIG_BITS+:CVT_DIG_BITS] =
              cvt_pre_bcd_e2[pre_digit*CVT_DIG_BITS+:CVT_DIG_BITS] + 4'd3;
        end
      end
      cvt_pre_bcd_e2 = {cvt_pre_bcd_e2[CVT_PRE_BCD_W-2:0], cvt_top_mag_e2[pre_step]};
    end
  end

  // ---------------------------------------------------------------------------
  // Decimal source
  // ---------------------------------------------------------------------------
  wire cvt_nan_e2 = (cvt_class_e2 == RDQ_CL_QNAN) | (cvt_class_e2 == RDQ_CL_SNAN);
  wire cvt_inf_e2 = cvt_class_e2 == RDQ_CL_INF;

  // Digit shift q + 35, clamped to 0 to 55. Both formats' shifts are formed
  // at once and the format picks one, which keeps its decode off the adders.
  wire signed [CVT_WIDE_W-1:0] cvt_exp_wide_e2 = {{(CVT_WIDE_W - RDQ_EXP_W) {1'b0}}, cvt_exp_e2};
  wire signed [CVT_WIDE_W-1:0] cvt_full64_e2 = cvt_exp_wide_e2 - CVT_BIAS64 + CVT_FRAC_S;
  wire signed [CVT_WIDE_W-1:0] cvt_full128_e2 = cvt_exp_wide_e2 - CVT_BIAS128 + CVT_FRAC_S;
  wire cvt_big64_e2 = cvt_full64_e2 > CVT_SHIFT_MAX_S;
  wire cvt_big128_e2 = cvt_full128_e2 > CVT_SHIFT_MAX_S;
  wire [CVT_SHIFT_W-1:0] cvt_shift64_e2 = (cvt_full64_e2 < 0) ? {CVT_SHIFT_W{1'b0}} :
      cvt_big64_e2 ? CVT_SHIFT_MAX_S[CVT_SHIFT_W-1:0] : cvt_full64_e2[CVT_SHIFT_W-1:0];
  wire [CVT_SHIFT_W-1:0] cvt_shift128_e2 = (cvt_full128_e2 < 0) ? {CVT_SHIFT_W{1'b0}} :
      cvt_big128_e2 ? CVT_SHIFT_MAX_S[CVT_SHIFT_W-1:0] : cvt_full128_e2[CVT_SHIFT_W-1:0];
  wire cvt_big_q_e2 = cvt_d64_e2 ? cvt_big64_e2 : cvt_big128_e2;
  wire [CVT_SHIFT_W-1:0] cvt_shift_e2 = cvt_d64_e2 ? cvt_shift64_e2 : cvt_shift128_e2;

  wire [CVT_SCALE_W-1:0] cvt_scaled_e2 = {
    {(CVT_SHIFT_MAX * CVT_DIG_BITS) {1'b0}},
    cvt_coef_e2,
    {(CVT_FRAC_DIG * CVT_DIG_BITS) {1'b0}}
  } << {cvt_shift_e2, 2'b00};

  wire cvt_coef_zero_e2 = ~|cvt_coef_e2;
  wire [CVT_INT_W-1:0] cvt_int_digits_e2 = cvt_scaled_e2[CVT_UNITS_BIT+:CVT_INT_W];
  wire cvt_over_e2 = (cvt_big_q_e2 & ~cvt_coef_zero_e2) | (|cvt_scaled_e2[CVT_SCALE_W-1:CVT_HIGH_BIT]);
  wire [CVT_DIG_BITS-1:0] cvt_first_e2 = cvt_scaled_e2[CVT_FIRST_BIT+:CVT_DIG_BITS];
  wire cvt_rest_e2 = |cvt_scaled_e2[CVT_FIRST_BIT-1:0];

  // Fraction code: 00 zero, 01 below one half, 10 one half, 11 above
  wire cvt_half_e2 = (cvt_first_e2 == 4'd5) & ~cvt_rest_e2;
  wire cvt_above_e2 = (cvt_first_e2 > 4'd5) | ((cvt_first_e2 == 4'd5) & cvt_rest_e2);
  wire [1:0] cvt_code_e2 = {
    cvt_half_e2 | cvt_above_e2, cvt_above_e2 | (~cvt_half_e2 & ((|cvt_first_e2) | cvt_rest_e2))
  };

  wire [CVT_INT_W-1:0] cvt_bcd_load_e2 = cvt_to_dec_e2 ?
      {{(CVT_INT_W - CVT_PRE_BCD_W) {1'b0}}, cvt_pre_bcd_e2} : cvt_int_digits_e2;

  // ===========================================================================
  // Iterations
  // ===========================================================================
  reg cvt_to_dec;
  reg cvt_d64;
  reg cvt_neg;
  reg cvt_nan;
  reg cvt_inf;
  reg cvt_over;
  reg [1:0] cvt_code;
  reg [CVT_MAG_W-1:0] cvt_mag;
  reg [CVT_INT_W-1:0] cvt_bcd;
  reg [CVT_ACC_W-1:0] cvt_acc;

  // ---------------------------------------------------------------------------
  // Binary to BCD
  // ---------------------------------------------------------------------------
  reg [CVT_INT_W-1:0] cvt_dabble_bcd;
  reg [CVT_MAG_W-1:0] cvt_dabble_mag;
  integer step;
  integer digit;

  always @(*) begin
    cvt_dabble_bcd = cvt_bcd;
    cvt_dabble_mag = cvt_mag;
    for (step = 0; step < CVT_BITS_PER_STEP; step = step + 1) begin
      for (digit = 0; digit < CVT_INT_DIG; digit = digit + 1) begin
        if (cvt_dabble_bcd[digit*CVT_DIG_BITS+:CVT_DIG_BITS] > 4'd4) begin
          cvt_dabble_bcd[digit*CVT_DIG_BITS+:CVT_DIG_BITS] =
              cvt_dabble_bcd[digit*CVT_DIG_BITS+:CVT_DIG_BITS] + 4'd3;
        end
      end
      cvt_dabble_bcd = {cvt_dabble_bcd[CVT_INT_W-2:0], cvt_dabble_mag[CVT_MAG_W-1]};
      cvt_dabble_mag = {cvt_dabble_mag[CVT_MAG_W-2:0], 1'b0};
    end
  end

  // ---------------------------------------------------------------------------
  // BCD to binary
  // ---------------------------------------------------------------------------
  // Four digits at once as acc x 10^4 plus their value, so the cycle holds
  // one multi-operand add instead of four in a row. 10^4 is
  // 2^13 + 2^10 + 2^9 + 2^8 + 2^4.
  wire [CVT_QUAD_W-1:0] cvt_quad3 = {10'd0, cvt_bcd[CVT_INT_W-1-:CVT_DIG_BITS]};
  wire [CVT_QUAD_W-1:0] cvt_quad2 = {10'd0, cvt_bcd[CVT_INT_W-1-CVT_DIG_BITS-:CVT_DIG_BITS]};
  wire [CVT_QUAD_W-1:0] cvt_quad1 = {10'd0, cvt_bcd[CVT_INT_W-1-2*CVT_DIG_BITS-:CVT_DIG_BITS]};
  wire [CVT_QUAD_W-1:0] cvt_quad0 = {10'd0, cvt_bcd[CVT_INT_W-1-3*CVT_DIG_BITS-:CVT_DIG_BITS]};
  wire [CVT_QUAD_W-1:0] cvt_quad_value = cvt_quad3 * CVT_THOUSAND + cvt_quad2 * CVT_HUNDRED +
      cvt_quad1 * CVT_TEN + cvt_quad0;

  wire [CVT_ACC_W-1:0] cvt_tens_acc = {cvt_acc[CVT_ACC_W-14:0], 13'd0} +
      {cvt_acc[CVT_ACC_W-11:0], 10'd0} + {cvt_acc[CVT_ACC_W-10:0], 9'd0} +
      {cvt_acc[CVT_ACC_W-9:0], 8'd0} + {cvt_acc[CVT_ACC_W-5:0], 4'd0} +
      {{(CVT_ACC_W - CVT_QUAD_W) {1'b0}}, cvt_quad_value};
  wire [CVT_INT_W-1:0] cvt_tens_bcd = {
    cvt_bcd[CVT_INT_W-4*CVT_DIG_BITS-1:0], {(4 * CVT_DIG_BITS) {1'b0}}
  };

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (cvt_start_e2) begin
      cvt_to_dec <= cvt_to_dec_e2;
      cvt_d64    <= cvt_d64_e2;
      cvt_neg    <= cvt_to_dec_e2 ? cvt_int_neg_e2 : cvt_sign_e2;
      cvt_nan    <= ~cvt_to_dec_e2 & cvt_nan_e2;
      cvt_inf    <= ~cvt_to_dec_e2 & cvt_inf_e2;
      cvt_over   <= ~cvt_to_dec_e2 & cvt_over_e2;
      cvt_code   <= cvt_to_dec_e2 ? 2'b00 : cvt_code_e2;
      cvt_mag    <= cvt_low_mag_e2;
      cvt_bcd    <= cvt_bcd_load_e2;
      cvt_acc    <= {CVT_ACC_W{1'b0}};
    end else if (cvt_step) begin
      if (cvt_to_dec) begin
        cvt_bcd <= cvt_dabble_bcd;
        cvt_mag <= cvt_dabble_mag;
      end else begin
        cvt_bcd <= cvt_tens_bcd;
        cvt_acc <= cvt_tens_acc;
      end
    end
  end

  // ===========================================================================
  // Last cycle: window
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Decimal result
  // ---------------------------------------------------------------------------
  // A D64 result of more than 16 digits moves right until its leading digit
  // is at window digit 17, and the pipeline rounds it.
  reg [CVT_LZD_W-1:0] cvt_lead_zeros;
  reg cvt_lead_found;

  always @(*) begin
    cvt_lead_zeros = CVT_INT_DIG[CVT_LZD_W-1:0];
    cvt_lead_found = 1'b0;
    for (digit = CVT_INT_DIG - 1; digit >= 0; digit = digit - 1) begin
      if (!cvt_lead_found && (|cvt_bcd[digit*CVT_DIG_BITS+:CVT_DIG_BITS])) begin
        cvt_lead_zeros = CVT_INT_DIG[CVT_LZD_W-1:0] - 1'b1 - digit[CVT_LZD_W-1:0];
        cvt_lead_found = 1'b1;
      end
    end
  end

  wire [CVT_DROP_W-1:0] cvt_drop_full = CVT_DROP_LIMIT[CVT_DROP_W-1:0] - cvt_lead_zeros[CVT_DROP_W-1:0];
  wire [CVT_DROP_W-1:0] cvt_drop = (cvt_d64 & (cvt_lead_zeros < CVT_DROP_LIMIT)) ? cvt_drop_full :
      {CVT_DROP_W{1'b0}};
  wire [CVT_DEC_EXT_W-1:0] cvt_dec_ext = {
    cvt_bcd, {(CVT_DEC_EXT_W - CVT_INT_W) {1'b0}}
  } >> {cvt_drop, 2'b00};
  wire [RDQ_WIN_W-1:0] cvt_dec_win = {
    {(RDQ_WIN_W - CVT_INT_W - CVT_DEC_LOW) {1'b0}},
    cvt_dec_ext[CVT_DEC_EXT_W-1-:CVT_INT_W+CVT_DEC_LOW]
  };
  wire cvt_dec_sticky = |cvt_dec_ext[CVT_DROP_MAX*CVT_DIG_BITS-1:0];
  wire [RDQ_EXP_W-1:0] cvt_dec_exp = CVT_DEC_EXP + {{(RDQ_EXP_W - CVT_DROP_W) {1'b0}}, cvt_drop};

  // ---------------------------------------------------------------------------
  // Integer result
  // ---------------------------------------------------------------------------
  wire cvt_int_over = |cvt_acc[CVT_ACC_W-1:CVT_LIMIT_W];
  wire [RDQ_WIN_W-1:0] cvt_int_win = {
    {(RDQ_WIN_W - CVT_LIMIT_W - CVT_BIN_UNITS) {1'b0}},
    cvt_acc[CVT_LIMIT_W-1:0],
    cvt_code,
    {CVT_CODE_LOW{1'b0}}
  };

  always @(*) begin
    if (cvt_to_dec) begin
      cvt_win        = cvt_dec_win;
      cvt_sticky     = cvt_dec_sticky;
      cvt_exp        = cvt_dec_exp;
      cvt_spec       = 1'b0;
      cvt_spec_class = RDQ_CL_ZERO;
    end else begin
      cvt_win        = cvt_int_win;
      cvt_sticky     = 1'b0;
      cvt_exp        = {RDQ_EXP_W{1'b0}};
      cvt_spec       = cvt_nan | cvt_inf | cvt_over | cvt_int_over;
      cvt_spec_class = cvt_nan ? RDQ_CL_QNAN : RDQ_CL_INF;
    end
  end

  // ===========================================================================
  // Modulo 3 check of the conversion
  // ===========================================================================
  rdq_bmul_cres u_cres (
      .clk           (clk),
      .rst_n         (rst_n),
      .iss_flush     (iss_flush),
      .cres_start_e2 (cvt_start_e2),
      .cres_to_dec_e2(cvt_to_dec_e2),
      .cres_neg_e2   (cvt_int_neg_e2),
      .cres_host_e2  (cvt_host_e2),
      .cres_coef_e2  (cvt_coef_e2),
      .cres_shift_e2 (cvt_shift_e2),
      .cres_step     (cvt_step),
      .cres_done     (cvt_done),
      .cres_to_dec   (cvt_to_dec),
      .cres_bcd      (cvt_bcd),
      .cres_acc      (cvt_acc),
      .cres_mag      (cvt_mag),
      .cres_fail_e6  (cvt_chk_e6)
  );

  assign cvt_sign = cvt_neg;
  assign cvt_spec_sign = ~cvt_nan & cvt_neg;
  assign cvt_spec_flags = {cvt_spec, {(RDQ_FLAG_W - 1) {1'b0}}};

endmodule
