// ============================================================================
// rdq_ddiv.v : decimal64 and decimal128 divide and square root engine
// ============================================================================
module rdq_ddiv (
    clk,
    rst_n,
    iss_valid_e2,
    iss_opcode_e2,
    iss_format_e2,
    iss_rm_e2,
    unp0_sign_e2,
    unp0_class_e2,
    unp0_coef_e2,
    unp0_exp_e2,
    unp0_lzc_e2,
    unp1_sign_e2,
    unp1_class_e2,
    unp1_coef_e2,
    unp1_exp_e2,
    unp1_lzc_e2,
    iss_div_cancel,
    ddiv_valid_e4,
    ddiv_sum_e4,
    ddiv_carry_e4,
    ddiv_cin_e4,
    ddiv_sticky_e4,
    ddiv_sign_e4,
    ddiv_exp_e4,
    ddiv_pref_e4,
    ddiv_spec_e4,
    ddiv_spec_class_e4,
    ddiv_spec_sign_e4,
    ddiv_spec_pay_e4,
    ddiv_spec_flags_e4,
    ddiv_chk_e6
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Sizes and schedule
  // ---------------------------------------------------------------------------
  localparam integer CLS_W = 3;
  localparam integer CNT_W = 6;
  localparam integer RDIG = 37;
  localparam integer RW = 4 * RDIG;
  localparam integer MDIG = RDQ_DIG34 + 1;
  localparam integer MW = 4 * MDIG;
  localparam integer NMULT = 9;
  localparam integer EST_W = 16;
  localparam integer THR_W = EST_W + 1;
  localparam integer EST_BIN_W = 15;
  localparam integer TZ_W = 6;
  localparam integer WIDE_W = RDQ_EXP_W + 1;

  // Count 0 is the setup cycle after E2. The bundle flops load at count
  // k - 4, which puts the result in E4 exactly k cycles after IS.
  localparam integer LAST34_VALUE = RDQ_K_DDIV34 - 4;
  localparam integer LAST16_VALUE = RDQ_K_DDIV16 - 4;
  localparam integer ITER34_VALUE = RDQ_DIG34 + 2;
  localparam integer ITER16_VALUE = RDQ_DIG16 + 2;
  localparam [CNT_W-1:0] LAST34 = LAST34_VALUE[CNT_W-1:0];
  localparam [CNT_W-1:0] LAST16 = LAST16_VALUE[CNT_W-1:0];
  localparam [CNT_W-1:0] ITER34 = ITER34_VALUE[CNT_W-1:0];
  localparam [CNT_W-1:0] ITER16 = ITER16_VALUE[CNT_W-1:0];

  // A root has P + 1 digits: the first from the table in the setup cycle,
  // then one a step. A decimal64 root moves down to the divide's window
  // place in the cycle after its last step.
  localparam integer ROOT34_VALUE = RDQ_DIG34;
  localparam integer ROOT16_VALUE = RDQ_DIG16;
  localparam integer ALIGN16_VALUE = RDQ_DIG16 + 1;
  localparam [CNT_W-1:0] ROOT34 = ROOT34_VALUE[CNT_W-1:0];
  localparam [CNT_W-1:0] ROOT16 = ROOT16_VALUE[CNT_W-1:0];
  localparam [CNT_W-1:0] ALIGN16 = ALIGN16_VALUE[CNT_W-1:0];
  localparam integer ALIGN_W = 4 * (RDQ_DIG34 - RDQ_DIG16);

  // Decimal64 coefficients are moved to the top of the 34-digit field
  localparam integer D64_LIFT_VALUE = RDQ_DIG34 - RDQ_DIG16;
  localparam [RDQ_LZC_W-1:0] D64_LIFT = D64_LIFT_VALUE[RDQ_LZC_W-1:0];

  // Exponents: leading quotient digit at window position P + 1
  localparam integer D128_TOP_VALUE = RDQ_DIG34 + 1;
  localparam integer D64_TOP_VALUE = RDQ_DIG16 + 1;
  localparam integer D128_QMIN_VALUE = -RDQ_D128_BIAS;
  localparam integer D64_QMIN_VALUE = -RDQ_D64_BIAS;
  localparam integer DEC_LTOP_VALUE = RDQ_WIN_DIG - 1;
  localparam [RDQ_EXP_W-1:0] D128_TOP = D128_TOP_VALUE[RDQ_EXP_W-1:0];
  localparam [RDQ_EXP_W-1:0] D64_TOP = D64_TOP_VALUE[RDQ_EXP_W-1:0];
  localparam [RDQ_EXP_W-1:0] D128_QMIN = D128_QMIN_VALUE[RDQ_EXP_W-1:0];
  localparam [RDQ_EXP_W-1:0] D64_QMIN = D64_QMIN_VALUE[RDQ_EXP_W-1:0];
  localparam [RDQ_EXP_W-1:0] D128_QMAX = RDQ_D128_QMAX[RDQ_EXP_W-1:0];
  localparam [RDQ_EXP_W-1:0] D64_QMAX = RDQ_D64_QMAX[RDQ_EXP_W-1:0];
  localparam [RDQ_EXP_W-1:0] DEC_LTOP = DEC_LTOP_VALUE[RDQ_EXP_W-1:0];
  localparam [RDQ_EXP_W-1:0] EXP_TWO = 16'd2;
  localparam integer DEC_LEAD_VALUE = RDQ_DIG34 - 1;
  localparam [RDQ_EXP_W-1:0] DEC_LEAD = DEC_LEAD_VALUE[RDQ_EXP_W-1:0];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire iss_valid_e2;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e2;
  input wire [RDQ_FMT_W-1:0] iss_format_e2;
  // The pipeline rounds, so the attribute is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDQ_RM_W-1:0] iss_rm_e2;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire unp0_sign_e2;
  input wire [CLS_W-1:0] unp0_class_e2;
  input wire [RDQ_COEF_W-1:0] unp0_coef_e2;
  input wire [RDQ_EXP_W-1:0] unp0_exp_e2;
  input wire [RDQ_LZC_W-1:0] unp0_lzc_e2;
  input wire unp1_sign_e2;
  input wire [CLS_W-1:0] unp1_class_e2;
  input wire [RDQ_COEF_W-1:0] unp1_coef_e2;
  input wire [RDQ_EXP_W-1:0] unp1_exp_e2;
  input wire [RDQ_LZC_W-1:0] unp1_lzc_e2;
  input wire iss_div_cancel;
  output reg ddiv_valid_e4;
  output reg [RDQ_WIN_W-1:0] ddiv_sum_e4;
  output wire [RDQ_WIN_W-1:0] ddiv_carry_e4;
  output wire ddiv_cin_e4;
  output reg ddiv_sticky_e4;
  output reg ddiv_sign_e4;
  output reg [RDQ_EXP_W-1:0] ddiv_exp_e4;
  output reg [RDQ_EXP_W-1:0] ddiv_pref_e4;
  output reg ddiv_spec_e4;
  output reg [CLS_W-1:0] ddiv_spec_class_e4;
  output reg ddiv_spec_sign_e4;
  output reg [RDQ_COEF_W-1:0] ddiv_spec_pay_e4;
  output reg [RDQ_FLAG_W-1:0] ddiv_spec_flags_e4;
  output wire ddiv_chk_e6;

  // ===========================================================================
  // Control
  // ===========================================================================
  wire ddiv_dec_e2 = (iss_format_e2 == RDQ_FMT_D64) | (iss_format_e2 == RDQ_FMT_D128);
  wire ddiv_sqrt_e2 = iss_opcode_e2 == RDQ_OP_SQRT;
  wire ddiv_op_e2 = (iss_opcode_e2 == RDQ_OP_DIV) | ddiv_sqrt_e2;
  wire ddiv_start_e2 = iss_valid_e2 & ddiv_op_e2 & ddiv_dec_e2 & ~iss_div_cancel;

  reg ddiv_busy;
  reg ddiv_d128;
  reg ddiv_sqrt;
  reg [CNT_W-1:0] ddiv_count;

  wire [CNT_W-1:0] ddiv_last = ddiv_d128 ? LAST34 : LAST16;
  wire [CNT_W-1:0] ddiv_iters = ddiv_sqrt ? (ddiv_d128 ? ROOT34 : ROOT16) :
      (ddiv_d128 ? ITER34 : ITER16);
  wire ddiv_setup = ddiv_busy & (ddiv_count == {CNT_W{1'b0}});
  wire ddiv_step = ddiv_busy & (ddiv_count != {CNT_W{1'b0}}) & (ddiv_count <= ddiv_iters);
  wire ddiv_align = ddiv_busy & ddiv_sqrt & ~ddiv_d128 & (ddiv_count == ALIGN16);
  wire ddiv_tail = ddiv_busy & (ddiv_count == ddiv_last - 1'b1);
  wire ddiv_fire = ddiv_busy & (ddiv_count == ddiv_last) & ~iss_div_cancel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddiv_busy  <= 1'b0;
      ddiv_d128  <= 1'b0;
      ddiv_sqrt  <= 1'b0;
      ddiv_count <= {CNT_W{1'b0}};
    end else if (ddiv_start_e2) begin
      ddiv_busy  <= 1'b1;
      ddiv_d128  <= iss_format_e2 == RDQ_FMT_D128;
      ddiv_sqrt  <= ddiv_sqrt_e2;
      ddiv_count <= {CNT_W{1'b0}};
    end else if (iss_div_cancel | ddiv_fire) begin
      ddiv_busy <= 1'b0;
    end else if (ddiv_busy) begin
      ddiv_count <= ddiv_count + 1'b1;
    end
  end

  // ===========================================================================
  // E2: classes, special results, normalize
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Operand classes
  // ---------------------------------------------------------------------------
  wire ddiv_snan0_e2 = unp0_class_e2 == RDQ_CL_SNAN;
  wire ddiv_snan1_e2 = unp1_class_e2 == RDQ_CL_SNAN;
  wire ddiv_nan0_e2 = ddiv_snan0_e2 | (unp0_class_e2 == RDQ_CL_QNAN);
  wire ddiv_nan1_e2 = ddiv_snan1_e2 | (unp1_class_e2 == RDQ_CL_QNAN);
  wire ddiv_inf0_e2 = unp0_class_e2 == RDQ_CL_INF;
  wire ddiv_inf1_e2 = unp1_class_e2 == RDQ_CL_INF;
  wire ddiv_zero0_e2 = unp0_class_e2 == RDQ_CL_ZERO;
  wire ddiv_zero1_e2 = unp1_class_e2 == RDQ_CL_ZERO;
  wire ddiv_sign_e2 = unp0_sign_e2 ^ unp1_sign_e2;

  // ---------------------------------------------------------------------------
  // Special results
  // ---------------------------------------------------------------------------
  wire ddiv_any_nan_e2 = ddiv_nan0_e2 | ddiv_nan1_e2;
  wire ddiv_pick1_e2 = ~ddiv_snan0_e2 & (ddiv_snan1_e2 | ~ddiv_nan0_e2);
  wire ddiv_invalid_e2 = (ddiv_zero0_e2 & ddiv_zero1_e2) | (ddiv_inf0_e2 & ddiv_inf1_e2);
  wire ddiv_divzero_e2 = ddiv_zero1_e2 & ~ddiv_zero0_e2 & ~ddiv_inf0_e2;
  wire ddiv_nan_out_e2 = ddiv_any_nan_e2 | ddiv_invalid_e2;

  wire ddiv_quo_spec_e2 = ddiv_nan_out_e2 | ddiv_inf0_e2 | ddiv_zero1_e2;
  wire ddiv_quo_sign_e2 = ddiv_any_nan_e2 ? (ddiv_pick1_e2 ? unp1_sign_e2 : unp0_sign_e2) :
      (~ddiv_invalid_e2 & ddiv_sign_e2);
  wire [RDQ_COEF_W-1:0] ddiv_quo_pay_e2 = ~ddiv_any_nan_e2 ? {RDQ_COEF_W{1'b0}} :
      ddiv_pick1_e2 ? unp1_coef_e2 : unp0_coef_e2;

  // Square root: a NaN, infinity or a value below zero. -0 is not special.
  wire ddiv_root_bad_e2 = unp0_sign_e2 & ~ddiv_zero0_e2 & ~ddiv_nan0_e2;
  wire ddiv_root_nan_e2 = ddiv_nan0_e2 | ddiv_root_bad_e2;
  wire ddiv_root_spec_e2 = ddiv_root_nan_e2 | ddiv_inf0_e2;
  wire ddiv_root_sign_e2 = ddiv_nan0_e2 & unp0_sign_e2;
  wire [RDQ_COEF_W-1:0] ddiv_root_pay_e2 = ddiv_nan0_e2 ? unp0_coef_e2 : {RDQ_COEF_W{1'b0}};

  wire ddiv_spec_e2 = ddiv_sqrt_e2 ? ddiv_root_spec_e2 : ddiv_quo_spec_e2;
  wire ddiv_nan_class_e2 = ddiv_sqrt_e2 ? ddiv_root_nan_e2 : ddiv_nan_out_e2;
  wire [CLS_W-1:0] ddiv_spec_class_e2 = ddiv_nan_class_e2 ? RDQ_CL_QNAN : RDQ_CL_INF;
  wire ddiv_spec_sign_e2 = ddiv_sqrt_e2 ? ddiv_root_sign_e2 : ddiv_quo_sign_e2;
  wire [RDQ_COEF_W-1:0] ddiv_spec_pay_e2 = ddiv_sqrt_e2 ? ddiv_root_pay_e2 : ddiv_quo_pay_e2;

  reg [RDQ_FLAG_W-1:0] ddiv_spec_flags_e2;

  always @(*) begin
    ddiv_spec_flags_e2 = {RDQ_FLAG_W{1'b0}};
    if (ddiv_sqrt_e2) begin
      ddiv_spec_flags_e2[RDQ_FLAG_NV] = ddiv_snan0_e2 | ddiv_root_bad_e2;
    end else begin
      ddiv_spec_flags_e2[RDQ_FLAG_NV] = ddiv_snan0_e2 | ddiv_snan1_e2 |
          (~ddiv_any_nan_e2 & ddiv_invalid_e2);
      ddiv_spec_flags_e2[RDQ_FLAG_DZ] = ~ddiv_any_nan_e2 & ddiv_divzero_e2;
    end
  end

  // Zero results: a finite value over infinity, zero over a finite non-zero
  // value, and the root of either zero, which keeps its sign
  wire ddiv_zero_inf_e2 = ~ddiv_sqrt_e2 & ~ddiv_spec_e2 & ddiv_inf1_e2;
  wire ddiv_zero_fin_e2 = ~ddiv_spec_e2 & (ddiv_sqrt_e2 | ~ddiv_inf1_e2) & ddiv_zero0_e2;
  wire ddiv_res_sign_e2 = ddiv_sqrt_e2 ? unp0_sign_e2 : ddiv_sign_e2;

  // ---------------------------------------------------------------------------
  // Normalize
  // ---------------------------------------------------------------------------
  // Both coefficients move up by their leading-zero counts, so the leading
  // digit lands in digit 33. A zero shifts out completely.
  wire [RDQ_LZC_W-1:0] ddiv_lift_e2 = (iss_format_e2 == RDQ_FMT_D64) ? D64_LIFT : {RDQ_LZC_W{1'b0}};
  wire [RDQ_LZC_W-1:0] ddiv_shift0_e2 = unp0_lzc_e2 + ddiv_lift_e2;
  wire [RDQ_LZC_W-1:0] ddiv_shift1_e2 = unp1_lzc_e2 + ddiv_lift_e2;
  wire [RDQ_COEF_W-1:0] ddiv_norm0_e2 = unp0_coef_e2 << {ddiv_shift0_e2, 2'b00};
  wire [RDQ_COEF_W-1:0] ddiv_norm1_e2 = unp1_coef_e2 << {ddiv_shift1_e2, 2'b00};

  // ---------------------------------------------------------------------------
  // Exponents
  // ---------------------------------------------------------------------------
  // Preferred exponent Q(s0) - Q(s1), and the exponent of window position 0
  // before the dividend scaling of the setup cycle
  wire [RDQ_EXP_W-1:0] ddiv_top_e2 = (iss_format_e2 == RDQ_FMT_D128) ? D128_TOP : D64_TOP;
  wire [RDQ_EXP_W-1:0] ddiv_quo_ideal_e2 = unp0_exp_e2 - unp1_exp_e2;
  wire [RDQ_EXP_W-1:0] ddiv_quo_base_e2 = ddiv_quo_ideal_e2 + {8'd0, unp1_lzc_e2} -
      {8'd0, unp0_lzc_e2} - ddiv_top_e2;

  // Square root: the normalized radicand c x 10^e has c in [1, 10). An odd
  // e takes the radicand as 10c, so the root's exponent is floor(e / 2) and
  // the preferred exponent floor(Q / 2).
  // The unpacked exponent is biased, which the divide's difference cancels
  wire [RDQ_EXP_W-1:0] ddiv_qmin_e2 = (iss_format_e2 == RDQ_FMT_D128) ? D128_QMIN : D64_QMIN;
  wire [RDQ_EXP_W-1:0] ddiv_q0_e2 = unp0_exp_e2 + ddiv_qmin_e2;
  wire [RDQ_EXP_W-1:0] ddiv_rad_exp_e2 = ddiv_q0_e2 + DEC_LEAD - {8'd0, ddiv_shift0_e2};
  wire ddiv_odd_e2 = ddiv_rad_exp_e2[0];
  wire [RDQ_EXP_W-1:0] ddiv_root_exp_e2 = {
    ddiv_rad_exp_e2[RDQ_EXP_W-1], ddiv_rad_exp_e2[RDQ_EXP_W-1:1]
  };
  wire [RDQ_EXP_W-1:0] ddiv_root_ideal_e2 = {ddiv_q0_e2[RDQ_EXP_W-1], ddiv_q0_e2[RDQ_EXP_W-1:1]};

  wire [RDQ_EXP_W-1:0] ddiv_ideal_e2 = ddiv_sqrt_e2 ? ddiv_root_ideal_e2 : ddiv_quo_ideal_e2;
  wire [RDQ_EXP_W-1:0] ddiv_base_e2 = ddiv_sqrt_e2 ? ddiv_root_exp_e2 - ddiv_top_e2 :
      ddiv_quo_base_e2;

  // ---------------------------------------------------------------------------
  // E2 registers
  // ---------------------------------------------------------------------------
  reg [RDQ_COEF_W-1:0] ddiv_norm0_e3;
  reg [RDQ_COEF_W-1:0] ddiv_norm1_e3;
  reg [RDQ_EXP_W-1:0] ddiv_ideal_e3;
  reg [RDQ_EXP_W-1:0] ddiv_base_e3;
  reg ddiv_sign_e3;
  reg ddiv_spec_e3;
  reg [CLS_W-1:0] ddiv_spec_class_e3;
  reg ddiv_spec_sign_e3;
  reg [RDQ_COEF_W-1:0] ddiv_spec_pay_e3;
  reg [RDQ_FLAG_W-1:0] ddiv_spec_flags_e3;
  reg ddiv_zero_inf_e3;
  reg ddiv_zero_fin_e3;
  reg ddiv_odd_e3;

  always @(posedge clk) begin
    if (ddiv_start_e2) begin
      ddiv_norm0_e3      <= ddiv_norm0_e2;
      ddiv_norm1_e3      <= ddiv_norm1_e2;
      ddiv_ideal_e3      <= ddiv_ideal_e2;
      ddiv_base_e3       <= ddiv_base_e2;
      ddiv_sign_e3       <= ddiv_res_sign_e2;
      ddiv_spec_e3       <= ddiv_spec_e2;
      ddiv_spec_class_e3 <= ddiv_spec_class_e2;
      ddiv_spec_sign_e3  <= ddiv_spec_sign_e2;
      ddiv_spec_pay_e3   <= ddiv_spec_pay_e2;
      ddiv_spec_flags_e3 <= ddiv_spec_flags_e2;
      ddiv_zero_inf_e3   <= ddiv_zero_inf_e2;
      ddiv_zero_fin_e3   <= ddiv_zero_fin_e2;
      ddiv_odd_e3        <= ddiv_odd_e2;
    end
  end

  // ===========================================================================
  // Setup: divisor multiples, thresholds, first remainder
  // ===========================================================================
  wire [NMULT*MW-1:0] ddiv_mult_e3;
  wire [NMULT*THR_W-1:0] ddiv_thr_pos_e3;
  wire [(NMULT-1)*EST_W-1:0] ddiv_thr_neg_e3;

  rdq_ddiv_mult u_mult (
      .mult_div    (ddiv_norm1_e3),
      .mult_all    (ddiv_mult_e3),
      .mult_thr_pos(ddiv_thr_pos_e3),
      .mult_thr_neg(ddiv_thr_neg_e3)
  );

  // A dividend below the divisor is taken ten times larger, so the quotient
  // lies in [1, 10) and its first digit is never zero. The first remainder
  // is the dividend over ten, with the divisor at digits 34 to 1.
  wire ddiv_scale_e3 = ~ddiv_sqrt & (ddiv_norm0_e3 < ddiv_norm1_e3);
  wire [RW-1:0] ddiv_rem_init_e3 = ddiv_scale_e3 ? {8'd0, ddiv_norm0_e3, 4'd0} :
      {12'd0, ddiv_norm0_e3};
  wire [RDQ_EXP_W-1:0] ddiv_exp_e3 = ddiv_base_e3 - {{(RDQ_EXP_W - 1) {1'b0}}, ddiv_scale_e3};

  // ---------------------------------------------------------------------------
  // Setup of a square root: first digit and first remainder
  // ---------------------------------------------------------------------------
  // The radicand's integer part N is its leading digit, or its leading two
  // for an odd exponent. The first root digit is floor(sqrt(N)) from the
  // table of squares, and N - digit^2 (at most 18) replaces the integer
  // part in the first remainder.
  function automatic [11:0] root_seed;
    input [6:0] value;
    integer trial;
    reg [6:0] square;
    reg [6:0] rest;
    reg [3:0] first;
    begin
      first = 4'd1;
      rest  = value - 7'd1;
      for (trial = 2; trial <= 9; trial = trial + 1) begin
        square = trial[6:0] * trial[6:0];
        if (value >= square) begin
          first = trial[3:0];
          rest  = value - square;
        end
      end
      root_seed = (rest >= 7'd10) ? {first, 4'd1, rest[3:0] - 4'd10} : {first, 4'd0, rest[3:0]};
    end
  endfunction

  wire [3:0] ddiv_lead_tens_e3 = ddiv_odd_e3 ? ddiv_norm0_e3[RDQ_COEF_W-1-:4] : 4'd0;
  wire [3:0] ddiv_lead_units_e3 = ddiv_odd_e3 ? ddiv_norm0_e3[RDQ_COEF_W-5-:4] :
      ddiv_norm0_e3[RDQ_COEF_W-1-:4];
  wire [6:0] ddiv_lead_e3 = {3'd0, ddiv_lead_tens_e3} * 7'd10 + {3'd0, ddiv_lead_units_e3};
  wire [11:0] ddiv_seed_e3 = root_seed(ddiv_lead_e3);
  wire [3:0] ddiv_first_e3 = ddiv_seed_e3[11:8];

  // Units at digit 34, tens at 35. The fraction digits below carry through
  // unchanged, the coefficient's last digit at 1, or at 2 for an odd
  // exponent.
  wire [RDQ_COEF_W-1:0] ddiv_rad_low_e3 = ddiv_odd_e3 ? {ddiv_norm0_e3[RDQ_COEF_W-9:0], 8'd0} :
      {ddiv_norm0_e3[RDQ_COEF_W-5:0], 4'd0};
  wire [RW-1:0] ddiv_root_rem_e3 = {4'd0, ddiv_seed_e3[7:0], ddiv_rad_low_e3};
  wire [RDQ_WIN_W-1:0] ddiv_root_s_e3 = {ddiv_first_e3, {(RDQ_WIN_W - 4) {1'b0}}};
  wire [RDQ_WIN_W-1:0] ddiv_root_sm_e3 = {ddiv_first_e3 - 4'd1, {(RDQ_WIN_W - 4) {1'b0}}};

  reg [NMULT*MW-1:0] ddiv_mult_it;
  reg [NMULT*THR_W-1:0] ddiv_thr_pos_it;
  reg [(NMULT-1)*EST_W-1:0] ddiv_thr_neg_it;
  reg [RDQ_EXP_W-1:0] ddiv_exp_it;

  always @(posedge clk) begin
    if (ddiv_setup) begin
      ddiv_mult_it    <= ddiv_mult_e3;
      ddiv_thr_pos_it <= ddiv_thr_pos_e3;
      ddiv_thr_neg_it <= ddiv_thr_neg_e3;
      ddiv_exp_it     <= ddiv_exp_e3;
    end
  end

  // ===========================================================================
  // Digit recurrence
  // ===========================================================================
  reg [RW-1:0] ddiv_rem_dig_it;
  reg [RDIG-1:1] ddiv_rem_car_it;
  reg [RDQ_WIN_W-1:0] ddiv_quo_it;
  reg [RDQ_WIN_W-1:0] ddiv_quom_it;

  wire [RW-1:0] ddiv_rem_dig_next;
  wire [RDIG-1:1] ddiv_rem_car_next;
  wire [RDQ_WIN_W-1:0] ddiv_quo_next;
  wire [RDQ_WIN_W-1:0] ddiv_quom_next;
  // The binary estimate has no reader but the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EST_BIN_W-1:0] ddiv_est;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EST_W-1:0] ddiv_est_bcd;
  wire ddiv_quo_neg;

  rdq_ddiv_iter u_iter (
      .iter_rem_dig     (ddiv_rem_dig_it[RW-5:0]),
      .iter_rem_car     (ddiv_rem_car_it[RDIG-2:1]),
      .iter_mult        (ddiv_mult_it),
      .iter_thr_pos     (ddiv_thr_pos_it),
      .iter_thr_neg     (ddiv_thr_neg_it),
      .iter_quo         (ddiv_quo_it[RDQ_WIN_W-5:0]),
      .iter_quom        (ddiv_quom_it[RDQ_WIN_W-5:0]),
      .iter_rem_dig_next(ddiv_rem_dig_next),
      .iter_rem_car_next(ddiv_rem_car_next),
      .iter_quo_next    (ddiv_quo_next),
      .iter_quom_next   (ddiv_quom_next),
      .iter_estimate    (ddiv_est),
      .iter_est_bcd     (ddiv_est_bcd),
      .iter_digit_neg   (ddiv_quo_neg)
  );

  // The square root shares the remainder, its estimate and the root
  // registers of the on-the-fly conversion
  wire [RW-1:0] ddiv_root_dig_next;
  wire [RDIG-1:1] ddiv_root_car_next;
  wire [RDQ_WIN_W-1:0] ddiv_root_s_next;
  wire [RDQ_WIN_W-1:0] ddiv_root_sm_next;
  wire ddiv_root_neg;
  wire [3:0] ddiv_root_digit;
  wire [3:0] ddiv_root_digit_m;

  rdq_ddiv_root u_root (
      .root_rem_dig     (ddiv_rem_dig_it[RW-5:0]),
      .root_rem_car     (ddiv_rem_car_it[RDIG-2:1]),
      .root_est         (ddiv_est_bcd),
      .root_s           (ddiv_quo_it),
      .root_sm          (ddiv_quom_it),
      .root_count       (ddiv_count),
      .root_rem_dig_next(ddiv_root_dig_next),
      .root_rem_car_next(ddiv_root_car_next),
      .root_s_next      (ddiv_root_s_next),
      .root_sm_next     (ddiv_root_sm_next),
      .root_digit_neg   (ddiv_root_neg),
      .root_digit       (ddiv_root_digit),
      .root_digit_m     (ddiv_root_digit_m)
  );

  wire [  RW-1:0] ddiv_init_dig = ddiv_sqrt ? ddiv_root_rem_e3 : ddiv_rem_init_e3;
  wire [  RW-1:0] ddiv_step_dig = ddiv_sqrt ? ddiv_root_dig_next : ddiv_rem_dig_next;
  wire [RDIG-1:1] ddiv_step_car = ddiv_sqrt ? ddiv_root_car_next : ddiv_rem_car_next;

  always @(posedge clk) begin
    if (ddiv_setup | ddiv_step) begin
      ddiv_rem_dig_it <= ddiv_setup ? ddiv_init_dig : ddiv_step_dig;
      ddiv_rem_car_it <= ddiv_setup ? {(RDIG - 1) {1'b0}} : ddiv_step_car;
    end
  end

  // A decimal64 root moves down 18 digits, so its units digit lands where
  // the divide leaves a quotient's leading digit
  reg [RDQ_WIN_W-1:0] ddiv_quo_load;
  reg [RDQ_WIN_W-1:0] ddiv_quom_load;

  always @(*) begin
    ddiv_quo_load  = ddiv_quo_next;
    ddiv_quom_load = ddiv_quom_next;
    if (ddiv_setup) begin
      ddiv_quo_load  = ddiv_sqrt ? ddiv_root_s_e3 : {RDQ_WIN_W{1'b0}};
      ddiv_quom_load = ddiv_sqrt ? ddiv_root_sm_e3 : {RDQ_WIN_W{1'b0}};
    end else if (ddiv_align) begin
      ddiv_quo_load  = {{ALIGN_W{1'b0}}, ddiv_quo_it[RDQ_WIN_W-1:ALIGN_W]};
      ddiv_quom_load = {{ALIGN_W{1'b0}}, ddiv_quom_it[RDQ_WIN_W-1:ALIGN_W]};
    end else if (ddiv_sqrt) begin
      ddiv_quo_load  = ddiv_root_s_next;
      ddiv_quom_load = ddiv_root_sm_next;
    end
  end

  always @(posedge clk) begin
    if (ddiv_setup | ddiv_step | ddiv_align) begin
      ddiv_quo_it  <= ddiv_quo_load;
      ddiv_quom_it <= ddiv_quom_load;
    end
  end

  // ===========================================================================
  // Tail, first cycle: remainder sign and zero, trailing zeros
  // ===========================================================================
  wire [RW-1:0] ddiv_rem_car_dig;
  wire [RW-1:0] ddiv_rem_tl;

  genvar digit;
  generate
    for (digit = 0; digit < RDIG; digit = digit + 1) begin : g_car_dig
      if (digit == 0) begin : g_low
        assign ddiv_rem_car_dig[3:0] = 4'd0;
      end else begin : g_up
        assign ddiv_rem_car_dig[4*digit+:4] = {3'd0, ddiv_rem_car_it[digit]};
      end
    end
  endgenerate

  rdq_ddiv_cpa #(
      .DIGITS(RDIG)
  ) u_resolve (
      .cpa_a  (ddiv_rem_dig_it),
      .cpa_b  (ddiv_rem_car_dig),
      .cpa_sum(ddiv_rem_tl)
  );

  // The remainder lies in (-10, 10) modulo 1000, so digit 36 is 9 exactly
  // when it is negative.
  wire ddiv_rem_neg_tl = ddiv_rem_tl[RW-1-:4] == 4'd9;
  wire ddiv_rem_zero_tl = ~|ddiv_rem_tl;

  // Trailing zero digits of the quotient, for an exact result
  wire [RDQ_WIN_DIG-1:0] ddiv_quo_nz_rev;

  generate
    for (digit = 0; digit < RDQ_WIN_DIG; digit = digit + 1) begin : g_quo_nz
      assign ddiv_quo_nz_rev[RDQ_WIN_DIG-1-digit] = |ddiv_quo_it[4*digit+:4];
    end
  endgenerate

  // The quotient of a finite division is never zero
  wire [TZ_W-1:0] ddiv_tz_tl;
  /* verilator lint_off UNUSEDSIGNAL */
  wire ddiv_quo_zero_tl;
  /* verilator lint_on UNUSEDSIGNAL */

  rdq_lzc #(
      .WIDTH  (RDQ_WIN_DIG),
      .COUNT_W(TZ_W)
  ) u_tz (
      .data (ddiv_quo_nz_rev),
      .count(ddiv_tz_tl),
      .zero (ddiv_quo_zero_tl)
  );

  // Exponent of the lowest non-zero quotient digit, and the subnormal round
  // position qmin - exp against the top of the window
  wire [RDQ_EXP_W-1:0] ddiv_qmin = ddiv_d128 ? D128_QMIN : D64_QMIN;
  wire [RDQ_EXP_W-1:0] ddiv_qmax = ddiv_d128 ? D128_QMAX : D64_QMAX;
  wire [RDQ_EXP_W-1:0] ddiv_low_tl = ddiv_exp_it + {{(RDQ_EXP_W - TZ_W) {1'b0}}, ddiv_tz_tl};
  wire signed [WIDE_W-1:0] ddiv_lsub_tl = $signed(
      {ddiv_qmin[RDQ_EXP_W-1], ddiv_qmin}
  ) - $signed(
      {ddiv_exp_it[RDQ_EXP_W-1], ddiv_exp_it}
  );
  wire signed [WIDE_W-1:0] ddiv_ltop_s = $signed({1'b0, DEC_LTOP});
  wire signed [WIDE_W-1:0] ddiv_lnext_s = $signed({1'b0, DEC_LTOP + 1'b1});
  wire ddiv_over_tl = ddiv_lsub_tl > ddiv_ltop_s;

  // A decimal128 quotient one digit above the window top is moved down one
  // digit. Anything further down is below a tenth of the last subnormal
  // unit, so a single low digit with sticky rounds the same way.
  wire ddiv_drop_tl = ddiv_d128 & (ddiv_lsub_tl == ddiv_lnext_s);
  wire ddiv_far_tl = ddiv_over_tl & ~ddiv_drop_tl;

  // Zero quotient exponent, clamped to the format
  wire signed [RDQ_EXP_W-1:0] ddiv_ideal_s = ddiv_ideal_e3;
  wire signed [RDQ_EXP_W-1:0] ddiv_qmin_s = ddiv_qmin;
  wire signed [RDQ_EXP_W-1:0] ddiv_qmax_s = ddiv_qmax;
  wire [RDQ_EXP_W-1:0] ddiv_zero_pref_tl = (ddiv_ideal_s < ddiv_qmin_s) ? ddiv_qmin :
      (ddiv_ideal_s > ddiv_qmax_s) ? ddiv_qmax : ddiv_ideal_e3;

  reg ddiv_rem_neg_t2;
  reg ddiv_rem_zero_t2;
  reg [RDQ_EXP_W-1:0] ddiv_low_t2;
  reg ddiv_drop_t2;
  reg ddiv_far_t2;
  reg [RDQ_EXP_W-1:0] ddiv_zero_pref_t2;

  always @(posedge clk) begin
    if (ddiv_tail) begin
      ddiv_rem_neg_t2   <= ddiv_rem_neg_tl;
      ddiv_rem_zero_t2  <= ddiv_rem_zero_tl;
      ddiv_low_t2       <= ddiv_low_tl;
      ddiv_drop_t2      <= ddiv_drop_tl;
      ddiv_far_t2       <= ddiv_far_tl;
      ddiv_zero_pref_t2 <= ddiv_zero_pref_tl;
    end
  end

  // ===========================================================================
  // Tail, second cycle: quotient select, exponents, bundle
  // ===========================================================================
  wire [RDQ_WIN_W-1:0] ddiv_quo_t2 = ddiv_rem_neg_t2 ? ddiv_quom_it : ddiv_quo_it;
  wire ddiv_low_dig_t2 = |ddiv_quo_t2[3:0];

  // Preferred exponent of an exact quotient, never above its lowest digit
  wire signed [RDQ_EXP_W-1:0] ddiv_low_s = ddiv_low_t2;
  wire [RDQ_EXP_W-1:0] ddiv_exact_pref_t2 = (ddiv_ideal_s < ddiv_low_s) ? ddiv_ideal_e3 :
      ddiv_low_t2;

  reg [RDQ_WIN_W-1:0] ddiv_sum_t2;
  reg ddiv_sticky_t2;
  reg [RDQ_EXP_W-1:0] ddiv_exp_t2;
  reg [RDQ_EXP_W-1:0] ddiv_pref_t2;

  always @(*) begin
    ddiv_sum_t2    = ddiv_quo_t2;
    ddiv_sticky_t2 = ~ddiv_rem_zero_t2;
    ddiv_exp_t2    = ddiv_exp_it;
    ddiv_pref_t2   = ddiv_rem_zero_t2 ? ddiv_exact_pref_t2 : ddiv_exp_it;
    if (ddiv_spec_e3) begin
      ddiv_sum_t2    = {RDQ_WIN_W{1'b0}};
      ddiv_sticky_t2 = 1'b0;
    end else if (ddiv_zero_inf_e3) begin
      ddiv_sum_t2    = {RDQ_WIN_W{1'b0}};
      ddiv_sticky_t2 = 1'b0;
      ddiv_exp_t2    = ddiv_qmin - EXP_TWO;
      ddiv_pref_t2   = ddiv_qmin;
    end else if (ddiv_zero_fin_e3) begin
      ddiv_sum_t2    = {RDQ_WIN_W{1'b0}};
      ddiv_sticky_t2 = 1'b0;
      ddiv_exp_t2    = ddiv_zero_pref_t2 - EXP_TWO;
      ddiv_pref_t2   = ddiv_zero_pref_t2;
    end else if (ddiv_far_t2) begin
      ddiv_sum_t2    = {{(RDQ_WIN_W - 1) {1'b0}}, 1'b1};
      ddiv_sticky_t2 = 1'b1;
      ddiv_exp_t2    = ddiv_qmin - DEC_LTOP;
      ddiv_pref_t2   = ddiv_qmin - DEC_LTOP;
    end else if (ddiv_drop_t2) begin
      ddiv_sum_t2    = {4'd0, ddiv_quo_t2[RDQ_WIN_W-1:4]};
      ddiv_sticky_t2 = ~ddiv_rem_zero_t2 | ddiv_low_dig_t2;
      ddiv_exp_t2    = ddiv_exp_it + 1'b1;
      ddiv_pref_t2   = ddiv_sticky_t2 ? ddiv_exp_it + 1'b1 : ddiv_exact_pref_t2;
    end
  end

  // ---------------------------------------------------------------------------
  // Bundle
  // ---------------------------------------------------------------------------
  // The divide wrapper ORs this bundle with the binary one, so every field
  // is zero outside the cycle that carries a result.
  assign ddiv_carry_e4 = {RDQ_WIN_W{1'b0}};
  assign ddiv_cin_e4   = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ddiv_valid_e4 <= 1'b0;
    end else begin
      ddiv_valid_e4 <= ddiv_fire;
    end
  end

  always @(posedge clk) begin
    ddiv_sum_e4        <= ddiv_sum_t2 & {RDQ_WIN_W{ddiv_fire}};
    ddiv_sticky_e4     <= ddiv_sticky_t2 & ddiv_fire;
    ddiv_sign_e4       <= ddiv_sign_e3 & ddiv_fire;
    ddiv_exp_e4        <= ddiv_exp_t2 & {RDQ_EXP_W{ddiv_fire}};
    ddiv_pref_e4       <= ddiv_pref_t2 & {RDQ_EXP_W{ddiv_fire}};
    ddiv_spec_e4       <= ddiv_spec_e3 & ddiv_fire;
    ddiv_spec_class_e4 <= ddiv_spec_class_e3 & {CLS_W{ddiv_fire}};
    ddiv_spec_sign_e4  <= ddiv_spec_sign_e3 & ddiv_fire;
    ddiv_spec_pay_e4   <= ddiv_spec_pay_e3 & {RDQ_COEF_W{ddiv_fire}};
    ddiv_spec_flags_e4 <= ddiv_spec_flags_e3 & {RDQ_FLAG_W{ddiv_fire}};
  end

  // ===========================================================================
  // Residue check
  // ===========================================================================
  // Special results and zero quotients skip the recurrence and are not judged
  wire ddiv_judge = ~ddiv_spec_e3 & ~ddiv_zero_inf_e3 & ~ddiv_zero_fin_e3;

  // Digit of the step, as written into the quotient and the quotient less one
  wire ddiv_digit_neg = ddiv_sqrt ? ddiv_root_neg : ddiv_quo_neg;
  wire [3:0] ddiv_digit = ddiv_sqrt ? ddiv_root_digit : ddiv_quo_next[3:0];
  wire [3:0] ddiv_digit_m = ddiv_sqrt ? ddiv_root_digit_m : ddiv_quom_next[3:0];

  rdq_ddiv_res u_res (
      .clk           (clk),
      .rst_n         (rst_n),
      .res_start_e2  (ddiv_start_e2),
      .res_coef0_e2  (unp0_coef_e2),
      .res_coef1_e2  (unp1_coef_e2),
      .res_setup     (ddiv_setup),
      .res_pretail   (ddiv_busy & (ddiv_count == ddiv_last - {{(CNT_W - 2) {1'b0}}, 2'd2})),
      .res_tail      (ddiv_tail),
      .res_fire      (ddiv_fire),
      .res_cancel    (iss_div_cancel),
      .res_judge     (ddiv_judge),
      .res_sqrt      (ddiv_sqrt),
      .res_norm0     (ddiv_norm0_e3),
      .res_norm1     (ddiv_norm1_e3),
      .res_first     (ddiv_sqrt ? ddiv_first_e3 : 4'd0),
      .res_step      (ddiv_step),
      .res_digit_neg (ddiv_digit_neg),
      .res_digit     (ddiv_digit),
      .res_digit_m   (ddiv_digit_m),
      .res_mult      (ddiv_mult_it),
      .res_rem_tl    (ddiv_rem_tl),
      .res_rem_neg_tl(ddiv_rem_neg_tl),
      .res_quo_t2    (ddiv_quo_t2),
      .res_chk_e6    (ddiv_chk_e6)
  );

endmodule
