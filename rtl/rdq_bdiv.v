// ============================================================================
// rdq_bdiv.v : binary128 radix-4 SRT divide and square root
// ============================================================================
module rdq_bdiv (
    clk,
    rst_n,
    iss_valid_e2,
    iss_opcode_e2,
    iss_format_e2,
    unp0_sign_e2,
    unp0_class_e2,
    unp0_nsig_e2,
    unp0_nexp_e2,
    unp1_sign_e2,
    unp1_class_e2,
    unp1_nsig_e2,
    unp1_nexp_e2,
    iss_div_cancel,
    bdiv_valid_e4,
    bdiv_sum_e4,
    bdiv_carry_e4,
    bdiv_cin_e4,
    bdiv_sticky_e4,
    bdiv_sign_e4,
    bdiv_exp_e4,
    bdiv_pref_e4,
    bdiv_spec_e4,
    bdiv_spec_class_e4,
    bdiv_spec_sign_e4,
    bdiv_spec_pay_e4,
    bdiv_spec_flags_e4,
    bdiv_chk_e6
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Recurrence layout
  // ---------------------------------------------------------------------------
  // Remainder, partial quotient and divisor share one fixed-point format of
  // 2 integer and 116 fraction bits, because |w| < 2.
  localparam integer BDIV_W = 118;
  localparam integer BDIV_FRAC = 116;
  localparam integer BDIV_CLS_W = 3;
  localparam integer BDIV_CNT_W = 6;
  localparam integer BDIV_WIDE_W = RDQ_EXP_W + 2;

  // The tail cycle follows the iterations, and the result leaves at the end
  // of it, RDQ_K_BDIV after IS.
  localparam integer BDIV_ITER = 58;
  localparam [BDIV_CNT_W-1:0] BDIV_LAST = BDIV_ITER[BDIV_CNT_W-1:0];
  localparam [BDIV_CNT_W-1:0] BDIV_ROOT_SKIP = 6'd2;

  // First digit weights 4^-1 (divide) and 4^-3 (square root, from S2)
  localparam integer BDIV_DIV_MASK_POS = BDIV_FRAC - 2;
  localparam integer BDIV_ROOT_MASK_POS = BDIV_FRAC - 6;

  // Square root starts from S2 = k/16, k = 8 + the number of edges
  // (2k - 1)^2 / 1024 that x reaches, so S2 is the root rounded to 1/16.
  localparam integer BDIV_ROOT_TOP_W = 10;
  localparam integer BDIV_ROOT_K_W = 5;
  localparam integer BDIV_ROOT_EDGES = 8;
  localparam [BDIV_ROOT_EDGES*BDIV_ROOT_TOP_W-1:0] BDIV_ROOT_EDGE = {
    10'd961, 10'd841, 10'd729, 10'd625, 10'd529, 10'd441, 10'd361, 10'd289
  };

  // Window placement: quotient in [1/4, 1/2) and root in [1/2, 1) both lead
  // at window bit 142.
  localparam integer BDIV_WIN_TOP = RDQ_WIN_W - 2;
  localparam integer BDIV_DIV_LOW = BDIV_WIN_TOP - (BDIV_FRAC - 2);
  localparam integer BDIV_ROOT_LOW = BDIV_WIN_TOP - (BDIV_FRAC - 1);

  // Exponent limits, as the exponent of window bit 0. At or above EXP_OVF
  // every result overflows, and below EXP_UNF every result is less than half
  // the smallest subnormal.
  localparam integer BDIV_EXP_OVF_VALUE = RDQ_B128_EMAXB + 1 - RDQ_B128_BIAS - BDIV_WIN_TOP;
  localparam integer BDIV_EXP_UNF_VALUE = 1 - RDQ_B128_BIAS - (RDQ_BSIG_W - 1) - (RDQ_WIN_W - 1);
  // Sticky alone is sent with its round position in the middle of the window
  localparam integer BDIV_EXP_TINY_VALUE = BDIV_EXP_UNF_VALUE + 37;
  localparam signed [BDIV_WIDE_W-1:0] BDIV_EXP_OVF = BDIV_EXP_OVF_VALUE[BDIV_WIDE_W-1:0];
  localparam signed [BDIV_WIDE_W-1:0] BDIV_EXP_UNF = BDIV_EXP_UNF_VALUE[BDIV_WIDE_W-1:0];
  localparam [RDQ_EXP_W-1:0] BDIV_EXP_TINY = BDIV_EXP_TINY_VALUE[RDQ_EXP_W-1:0];
  localparam signed [BDIV_WIDE_W-1:0] BDIV_EXP_POS = BDIV_WIN_TOP[BDIV_WIDE_W-1:0];
  localparam signed [BDIV_WIDE_W-1:0] BDIV_BIAS = RDQ_B128_BIAS[BDIV_WIDE_W-1:0];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire iss_valid_e2;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e2;
  input wire [RDQ_FMT_W-1:0] iss_format_e2;
  input wire unp0_sign_e2;
  input wire [BDIV_CLS_W-1:0] unp0_class_e2;
  input wire [RDQ_BSIG_W-1:0] unp0_nsig_e2;
  input wire [RDQ_EXP_W-1:0] unp0_nexp_e2;
  input wire unp1_sign_e2;
  input wire [BDIV_CLS_W-1:0] unp1_class_e2;
  input wire [RDQ_BSIG_W-1:0] unp1_nsig_e2;
  input wire [RDQ_EXP_W-1:0] unp1_nexp_e2;
  input wire iss_div_cancel;

  output reg bdiv_valid_e4;
  output reg [RDQ_WIN_W-1:0] bdiv_sum_e4;
  output wire [RDQ_WIN_W-1:0] bdiv_carry_e4;
  output wire bdiv_cin_e4;
  output reg bdiv_sticky_e4;
  output reg bdiv_sign_e4;
  output reg [RDQ_EXP_W-1:0] bdiv_exp_e4;
  output wire [RDQ_EXP_W-1:0] bdiv_pref_e4;
  output reg bdiv_spec_e4;
  output reg [BDIV_CLS_W-1:0] bdiv_spec_class_e4;
  output reg bdiv_spec_sign_e4;
  output wire [RDQ_COEF_W-1:0] bdiv_spec_pay_e4;
  output reg [RDQ_FLAG_W-1:0] bdiv_spec_flags_e4;
  output wire bdiv_chk_e6;

  // The quotient leaves resolved, and binary has neither a preferred
  // exponent nor a NaN payload.
  assign bdiv_carry_e4 = {RDQ_WIN_W{1'b0}};
  assign bdiv_cin_e4 = 1'b0;
  assign bdiv_pref_e4 = {RDQ_EXP_W{1'b0}};
  assign bdiv_spec_pay_e4 = {RDQ_COEF_W{1'b0}};

  // ===========================================================================
  // E2
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------
  wire bdiv_div_e2 = iss_opcode_e2 == RDQ_OP_DIV;
  wire bdiv_sqrt_e2 = iss_opcode_e2 == RDQ_OP_SQRT;
  wire bdiv_start_e2 = iss_valid_e2 & (iss_format_e2 == RDQ_FMT_B128) &
      (bdiv_div_e2 | bdiv_sqrt_e2) & ~iss_div_cancel;

  // ---------------------------------------------------------------------------
  // Special results
  // ---------------------------------------------------------------------------
  wire bdiv_zero0_e2 = unp0_class_e2 == RDQ_CL_ZERO;
  wire bdiv_zero1_e2 = unp1_class_e2 == RDQ_CL_ZERO;
  wire bdiv_inf0_e2 = unp0_class_e2 == RDQ_CL_INF;
  wire bdiv_inf1_e2 = unp1_class_e2 == RDQ_CL_INF;
  wire bdiv_snan0_e2 = unp0_class_e2 == RDQ_CL_SNAN;
  wire bdiv_snan1_e2 = unp1_class_e2 == RDQ_CL_SNAN;
  wire bdiv_nan0_e2 = bdiv_snan0_e2 | (unp0_class_e2 == RDQ_CL_QNAN);
  wire bdiv_nan1_e2 = bdiv_snan1_e2 | (unp1_class_e2 == RDQ_CL_QNAN);
  wire bdiv_xsign_e2 = unp0_sign_e2 ^ unp1_sign_e2;

  wire bdiv_div_nan_e2 = bdiv_nan0_e2 | bdiv_nan1_e2;
  wire bdiv_div_invalid_e2 = (bdiv_zero0_e2 & bdiv_zero1_e2) | (bdiv_inf0_e2 & bdiv_inf1_e2);
  wire bdiv_div_byzero_e2 = bdiv_zero1_e2 & ~bdiv_zero0_e2 & ~bdiv_inf0_e2 & ~bdiv_nan0_e2;
  wire bdiv_div_inf_e2 = bdiv_inf0_e2 | bdiv_div_byzero_e2;
  wire bdiv_div_zero_e2 = bdiv_zero0_e2 | bdiv_inf1_e2;

  wire bdiv_root_neg_e2 = unp0_sign_e2 & ~bdiv_zero0_e2 & ~bdiv_nan0_e2;

  reg bdiv_spec_e2;
  reg bdiv_qnan_e2;
  reg bdiv_zero_e2;
  reg bdiv_nv_e2;
  reg bdiv_dz_e2;
  reg bdiv_sign_e2;

  // A NaN result takes priority over every other case, then invalid, then
  // infinity and zero.
  always @* begin
    bdiv_nv_e2 = 1'b0;
    bdiv_dz_e2 = 1'b0;
    if (bdiv_sqrt_e2) begin
      bdiv_qnan_e2 = bdiv_nan0_e2 | bdiv_root_neg_e2;
      bdiv_spec_e2 = bdiv_qnan_e2 | bdiv_inf0_e2;
      bdiv_zero_e2 = bdiv_zero0_e2;
      bdiv_nv_e2   = bdiv_snan0_e2 | (bdiv_root_neg_e2 & ~bdiv_nan0_e2);
      bdiv_sign_e2 = unp0_sign_e2;
    end else begin
      bdiv_qnan_e2 = bdiv_div_nan_e2 | bdiv_div_invalid_e2;
      bdiv_spec_e2 = bdiv_qnan_e2 | bdiv_div_inf_e2;
      bdiv_zero_e2 = bdiv_div_zero_e2;
      bdiv_nv_e2   = bdiv_snan0_e2 | bdiv_snan1_e2 | (bdiv_div_invalid_e2 & ~bdiv_div_nan_e2);
      bdiv_dz_e2   = bdiv_div_byzero_e2 & ~bdiv_nan1_e2;
      bdiv_sign_e2 = bdiv_xsign_e2;
    end
  end

  wire [RDQ_FLAG_W-1:0] bdiv_flags_e2 = ({RDQ_FLAG_W{bdiv_nv_e2}} & (1 << RDQ_FLAG_NV)) |
      ({RDQ_FLAG_W{bdiv_dz_e2}} & (1 << RDQ_FLAG_DZ));

  // ---------------------------------------------------------------------------
  // Initial remainder
  // ---------------------------------------------------------------------------
  // Divide: w0 = x/4, or x/2 when x < d, so that the quotient lies in
  // [1/4, 1/2) and |w0| <= 2d/3. Square root: x = m/4 for an even exponent
  // and m/2 for an odd one, so x lies in [1/4, 1) and its root in [1/2, 1).
  wire bdiv_less_e2 = unp0_nsig_e2 < unp1_nsig_e2;

  // The bias is odd, so an even nexp is an odd exponent
  wire bdiv_odd_e2 = ~unp0_nexp_e2[0];

  // Divide and square root shift x on their own, so that the long compare
  // does not feed the root start below.
  wire [BDIV_W-1:0] bdiv_div_x_e2 = bdiv_less_e2 ? {2'b00, unp0_nsig_e2, 3'b000} :
      {3'b000, unp0_nsig_e2, 2'b00};
  wire [BDIV_FRAC-1:0] bdiv_root_x_e2 = bdiv_odd_e2 ? {unp0_nsig_e2, 3'b000} :
      {1'b0, unp0_nsig_e2, 2'b00};
  wire [BDIV_W-1:0] bdiv_d_e2 = {1'b0, unp1_nsig_e2, 4'b0000};

  wire [BDIV_ROOT_TOP_W-1:0] bdiv_root_top_e2 = bdiv_root_x_e2[BDIV_FRAC-1-:BDIV_ROOT_TOP_W];
  reg [BDIV_ROOT_K_W-1:0] bdiv_root_k_e2;
  integer edge_index;

  always @* begin
    bdiv_root_k_e2 = 5'd8;
    for (edge_index = 0; edge_index < BDIV_ROOT_EDGES; edge_index = edge_index + 1) begin
      if (bdiv_root_top_e2 >= BDIV_ROOT_EDGE[edge_index*BDIV_ROOT_TOP_W+:BDIV_ROOT_TOP_W]) begin
        bdiv_root_k_e2 = bdiv_root_k_e2 + 5'd1;
      end
    end
  end

  // k^2 modulo 64, as only 2 integer bits of w2 are kept
  reg [5:0] bdiv_root_ksq_e2;

  always @* begin
    case (bdiv_root_k_e2)
      5'd9:    bdiv_root_ksq_e2 = 6'd17;
      5'd10:   bdiv_root_ksq_e2 = 6'd36;
      5'd11:   bdiv_root_ksq_e2 = 6'd57;
      5'd12:   bdiv_root_ksq_e2 = 6'd16;
      5'd13:   bdiv_root_ksq_e2 = 6'd41;
      5'd14:   bdiv_root_ksq_e2 = 6'd4;
      5'd15:   bdiv_root_ksq_e2 = 6'd33;
      default: bdiv_root_ksq_e2 = 6'd0;
    endcase
  end

  // w2 = 16x - k^2/16 only changes the integer and top four fraction bits
  wire [BDIV_W-1:0] bdiv_x16_e2 = {bdiv_root_x_e2[BDIV_W-5:0], 4'b0000};
  wire [5:0] bdiv_root_top_w_e2 = bdiv_x16_e2[BDIV_W-1-:6] - bdiv_root_ksq_e2;
  wire [BDIV_W-1:0] bdiv_root_w_e2 = {bdiv_root_top_w_e2, bdiv_x16_e2[BDIV_W-7:0]};

  wire [BDIV_ROOT_K_W-1:0] bdiv_root_km_e2 = bdiv_root_k_e2 - 5'd1;
  wire [BDIV_W-1:0] bdiv_root_s_e2 = {
    {(BDIV_W - BDIV_FRAC - 1) {1'b0}}, bdiv_root_k_e2, {(BDIV_FRAC - 4) {1'b0}}
  };
  wire [BDIV_W-1:0] bdiv_root_sm_e2 = {
    {(BDIV_W - BDIV_FRAC - 1) {1'b0}}, bdiv_root_km_e2, {(BDIV_FRAC - 4) {1'b0}}
  };

  wire [BDIV_W-1:0] bdiv_ws_e2 = bdiv_sqrt_e2 ? bdiv_root_w_e2 : bdiv_div_x_e2;
  wire [BDIV_W-1:0] bdiv_q_e2 = bdiv_sqrt_e2 ? bdiv_root_s_e2 : {BDIV_W{1'b0}};
  wire [BDIV_W-1:0] bdiv_qm_e2 = bdiv_sqrt_e2 ? bdiv_root_sm_e2 :
      {{(BDIV_W - BDIV_FRAC) {1'b1}}, {BDIV_FRAC{1'b0}}};
  wire [BDIV_W-1:0] bdiv_unit_e2 = {{(BDIV_W - 1) {1'b0}}, 1'b1};
  wire [BDIV_W-1:0] bdiv_mask_e2 = bdiv_sqrt_e2 ? (bdiv_unit_e2 << BDIV_ROOT_MASK_POS) :
      (bdiv_unit_e2 << BDIV_DIV_MASK_POS);

  // ---------------------------------------------------------------------------
  // Result exponent
  // ---------------------------------------------------------------------------
  // Exponent of window bit 0, with the leading bit at 142. That bit has the
  // exponent e0 - e1 - less for a quotient and floor(e0 / 2) for a root.
  wire signed [BDIV_WIDE_W-1:0] bdiv_nexp0_e2 = {{2{unp0_nexp_e2[RDQ_EXP_W-1]}}, unp0_nexp_e2};
  wire signed [BDIV_WIDE_W-1:0] bdiv_nexp1_e2 = {{2{unp1_nexp_e2[RDQ_EXP_W-1]}}, unp1_nexp_e2};
  wire signed [BDIV_WIDE_W-1:0] bdiv_less_wide_e2 = {{(BDIV_WIDE_W - 1) {1'b0}}, bdiv_less_e2};
  wire signed [BDIV_WIDE_W-1:0] bdiv_div_exp_e2 = bdiv_nexp0_e2 - bdiv_nexp1_e2 - BDIV_EXP_POS -
      bdiv_less_wide_e2;
  wire signed [BDIV_WIDE_W-1:0] bdiv_root_e_e2 = bdiv_nexp0_e2 - BDIV_BIAS;
  wire signed [BDIV_WIDE_W-1:0] bdiv_root_exp_e2 = (bdiv_root_e_e2 >>> 1) - BDIV_EXP_POS;
  wire signed [BDIV_WIDE_W-1:0] bdiv_exp_wide_e2 = bdiv_sqrt_e2 ? bdiv_root_exp_e2 :
      bdiv_div_exp_e2;

  // Out-of-range exponents would wrap in the 16-bit rounder arithmetic. An
  // overflow is sent as 1.0 at the lowest overflowing exponent, so that no
  // rounding carry can follow, and a result below half the smallest
  // subnormal as sticky alone.
  wire bdiv_huge_e2 = bdiv_exp_wide_e2 >= BDIV_EXP_OVF;
  wire bdiv_tiny_e2 = bdiv_exp_wide_e2 < BDIV_EXP_UNF;
  wire [RDQ_EXP_W-1:0] bdiv_exp_e2 = bdiv_huge_e2 ? BDIV_EXP_OVF[RDQ_EXP_W-1:0] :
      bdiv_tiny_e2 ? BDIV_EXP_TINY : bdiv_exp_wide_e2[RDQ_EXP_W-1:0];

  // ===========================================================================
  // Iterations
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  reg bdiv_busy;
  reg [BDIV_CNT_W-1:0] bdiv_count;
  wire bdiv_tail = bdiv_busy & (bdiv_count == BDIV_LAST);
  wire bdiv_finish = bdiv_tail & ~iss_div_cancel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bdiv_busy  <= 1'b0;
      bdiv_count <= {BDIV_CNT_W{1'b0}};
    end else if (bdiv_start_e2) begin
      bdiv_busy  <= 1'b1;
      bdiv_count <= {BDIV_CNT_W{1'b0}};
    end else if (iss_div_cancel | bdiv_tail) begin
      bdiv_busy  <= 1'b0;
      bdiv_count <= {BDIV_CNT_W{1'b0}};
    end else if (bdiv_busy) begin
      bdiv_count <= bdiv_count + 6'd1;
    end
  end

  // ---------------------------------------------------------------------------
  // Operation state
  // ---------------------------------------------------------------------------
  reg bdiv_sqrt;
  reg bdiv_spec;
  reg bdiv_qnan;
  reg bdiv_zero;
  reg bdiv_huge;
  reg bdiv_tiny;
  reg bdiv_sign;
  reg [RDQ_FLAG_W-1:0] bdiv_flags;
  reg [RDQ_EXP_W-1:0] bdiv_exp;
  reg [BDIV_W-1:0] bdiv_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bdiv_sqrt  <= 1'b0;
      bdiv_spec  <= 1'b0;
      bdiv_qnan  <= 1'b0;
      bdiv_zero  <= 1'b0;
      bdiv_huge  <= 1'b0;
      bdiv_tiny  <= 1'b0;
      bdiv_sign  <= 1'b0;
      bdiv_flags <= {RDQ_FLAG_W{1'b0}};
    end else if (bdiv_start_e2) begin
      bdiv_sqrt  <= bdiv_sqrt_e2;
      bdiv_spec  <= bdiv_spec_e2;
      bdiv_qnan  <= bdiv_qnan_e2;
      bdiv_zero  <= bdiv_zero_e2;
      bdiv_huge  <= bdiv_huge_e2;
      bdiv_tiny  <= bdiv_tiny_e2;
      bdiv_sign  <= bdiv_sign_e2;
      bdiv_flags <= bdiv_flags_e2;
    end
  end

  always @(posedge clk) begin
    if (bdiv_start_e2) begin
      bdiv_exp <= bdiv_exp_e2;
      bdiv_d   <= bdiv_d_e2;
    end
  end

  // ---------------------------------------------------------------------------
  // Recurrence
  // ---------------------------------------------------------------------------
  // Square root starts at j = 2, so it holds for the first two cycles.
  reg [BDIV_W-1:0] bdiv_ws;
  reg [BDIV_W-1:0] bdiv_wc;
  reg [BDIV_W-1:0] bdiv_q;
  reg [BDIV_W-1:0] bdiv_qm;
  reg [BDIV_W-1:0] bdiv_mask;
  wire [BDIV_W-1:0] bdiv_ws_next;
  wire [BDIV_W-1:0] bdiv_wc_next;
  wire [BDIV_W-1:0] bdiv_q_next;
  wire [BDIV_W-1:0] bdiv_qm_next;
  wire bdiv_digit_pos;
  wire bdiv_digit_neg;
  wire bdiv_digit_two;

  wire bdiv_run = bdiv_busy & (bdiv_count < BDIV_LAST) &
      (~bdiv_sqrt | (bdiv_count >= BDIV_ROOT_SKIP));

  rdq_bdiv_step u_step (
      .step_sqrt     (bdiv_sqrt),
      .step_ws       (bdiv_ws),
      .step_wc       (bdiv_wc),
      .step_q        (bdiv_q),
      .step_qm       (bdiv_qm),
      .step_mask     (bdiv_mask),
      .step_d        (bdiv_d),
      .step_ws_next  (bdiv_ws_next),
      .step_wc_next  (bdiv_wc_next),
      .step_q_next   (bdiv_q_next),
      .step_qm_next  (bdiv_qm_next),
      .step_digit_pos(bdiv_digit_pos),
      .step_digit_neg(bdiv_digit_neg),
      .step_digit_two(bdiv_digit_two)
  );

  always @(posedge clk) begin
    if (bdiv_start_e2) begin
      bdiv_ws   <= bdiv_ws_e2;
      bdiv_wc   <= {BDIV_W{1'b0}};
      bdiv_q    <= bdiv_q_e2;
      bdiv_qm   <= bdiv_qm_e2;
      bdiv_mask <= bdiv_mask_e2;
    end else if (bdiv_run) begin
      bdiv_ws   <= bdiv_ws_next;
      bdiv_wc   <= bdiv_wc_next;
      bdiv_q    <= bdiv_q_next;
      bdiv_qm   <= bdiv_qm_next;
      bdiv_mask <= {2'b00, bdiv_mask[BDIV_W-1:2]};
    end
  end

  // ===========================================================================
  // Tail
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Remainder sign and zero
  // ---------------------------------------------------------------------------
  // A negative final remainder means the quotient is one unit high, and the
  // corrected remainder w + d (or its root analogue) is then never zero.
  // The zero test needs no carry chain: ws + wc is zero exactly when every
  // sum bit ws ^ wc equals the OR of the two bits below it.
  wire [BDIV_W-1:0] bdiv_rem = bdiv_ws + bdiv_wc;
  wire bdiv_rem_neg = bdiv_rem[BDIV_W-1];
  wire bdiv_rem_nz = |((bdiv_ws ^ bdiv_wc) ^{bdiv_ws[BDIV_W-2:0] | bdiv_wc[BDIV_W-2:0], 1'b0});
  wire [BDIV_FRAC-1:0] bdiv_quot = bdiv_rem_neg ? bdiv_qm[BDIV_FRAC-1:0] : bdiv_q[BDIV_FRAC-1:0];

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  wire [RDQ_WIN_W-1:0] bdiv_div_win = {
    {(RDQ_WIN_W - 1 - BDIV_WIN_TOP) {1'b0}}, bdiv_quot[BDIV_FRAC-2:0], {BDIV_DIV_LOW{1'b0}}
  };
  wire [RDQ_WIN_W-1:0] bdiv_root_win = {
    {(RDQ_WIN_W - 1 - BDIV_WIN_TOP) {1'b0}}, bdiv_quot[BDIV_FRAC-1:0], {BDIV_ROOT_LOW{1'b0}}
  };
  wire [RDQ_WIN_W-1:0] bdiv_one_win = {
    {(RDQ_WIN_W - 1 - BDIV_WIN_TOP) {1'b0}}, 1'b1, {BDIV_WIN_TOP{1'b0}}
  };

  reg [RDQ_WIN_W-1:0] bdiv_win;
  reg bdiv_sticky;

  always @* begin
    if (bdiv_spec | bdiv_zero | bdiv_tiny) begin
      bdiv_win = {RDQ_WIN_W{1'b0}};
    end else if (bdiv_huge) begin
      bdiv_win = bdiv_one_win;
    end else begin
      bdiv_win = bdiv_sqrt ? bdiv_root_win : bdiv_div_win;
    end
    bdiv_sticky = ~bdiv_spec & ~bdiv_zero & (bdiv_huge | bdiv_tiny | bdiv_rem_nz);
  end

  // ---------------------------------------------------------------------------
  // Hand-over bundle
  // ---------------------------------------------------------------------------
  // Every field is zero outside the valid cycle, so the divide engine can OR
  // this bundle with the decimal one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bdiv_valid_e4      <= 1'b0;
      bdiv_sticky_e4     <= 1'b0;
      bdiv_sign_e4       <= 1'b0;
      bdiv_spec_e4       <= 1'b0;
      bdiv_spec_class_e4 <= {BDIV_CLS_W{1'b0}};
      bdiv_spec_sign_e4  <= 1'b0;
      bdiv_spec_flags_e4 <= {RDQ_FLAG_W{1'b0}};
    end else begin
      bdiv_valid_e4 <= bdiv_finish;
      bdiv_sticky_e4 <= bdiv_finish & bdiv_sticky;
      bdiv_sign_e4 <= bdiv_finish & bdiv_sign & ~bdiv_qnan;
      bdiv_spec_e4 <= bdiv_finish & bdiv_spec;
      bdiv_spec_class_e4 <= ~bdiv_finish ? {BDIV_CLS_W{1'b0}} :
          (bdiv_qnan ? RDQ_CL_QNAN : RDQ_CL_INF);
      bdiv_spec_sign_e4 <= bdiv_finish & bdiv_spec & bdiv_sign & ~bdiv_qnan;
      bdiv_spec_flags_e4 <= {RDQ_FLAG_W{bdiv_finish}} & bdiv_flags;
    end
  end

  always @(posedge clk) begin
    bdiv_sum_e4 <= {RDQ_WIN_W{bdiv_finish}} & bdiv_win;
    bdiv_exp_e4 <= {RDQ_EXP_W{bdiv_finish}} & (bdiv_zero ? {RDQ_EXP_W{1'b0}} : bdiv_exp);
  end

  // ===========================================================================
  // Residue check
  // ===========================================================================
  // Special results and zero quotients skip the recurrence and are not judged
  rdq_bdiv_res u_res (
      .clk          (clk),
      .rst_n        (rst_n),
      .res_start_e2 (bdiv_start_e2),
      .res_nsig0_e2 (unp0_nsig_e2),
      .res_nsig1_e2 (unp1_nsig_e2),
      .res_wide_e2  (bdiv_sqrt_e2 ? bdiv_odd_e2 : bdiv_less_e2),
      .res_first_e2 (bdiv_sqrt_e2 ? bdiv_root_k_e2 : {BDIV_ROOT_K_W{1'b0}}),
      .res_step     (bdiv_run),
      .res_step_odd (bdiv_count[0]),
      .res_digit_pos(bdiv_digit_pos),
      .res_digit_neg(bdiv_digit_neg),
      .res_digit_two(bdiv_digit_two),
      .res_pretail  (bdiv_busy & (bdiv_count == BDIV_LAST - 6'd1)),
      .res_tail     (bdiv_tail),
      .res_finish   (bdiv_finish),
      .res_cancel   (iss_div_cancel),
      .res_judge    (~bdiv_spec & ~bdiv_zero),
      .res_sqrt     (bdiv_sqrt),
      .res_d        (bdiv_d),
      .res_ws       (bdiv_ws),
      .res_wc       (bdiv_wc),
      .res_rem_neg  (bdiv_rem_neg),
      .res_q        (bdiv_q[BDIV_FRAC-1:0]),
      .res_qm       (bdiv_qm[BDIV_FRAC-1:0]),
      .res_chk_e6   (bdiv_chk_e6)
  );

endmodule
