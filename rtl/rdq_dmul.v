// ============================================================================
// rdq_dmul.v : decimal64 and decimal128 multiplier and FMA
// ============================================================================
module rdq_dmul (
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
    unp2_sign_e2,
    unp2_class_e2,
    unp2_coef_e2,
    unp2_exp_e2,
    unp2_lzc_e2,
    unp2_nsig_e2,
    unp2_nexp_e2,
    iss_flush,
    dmul_valid_e4,
    dmul_sum_e4,
    dmul_carry_e4,
    dmul_cin_e4,
    dmul_sticky_e4,
    dmul_sign_e4,
    dmul_exp_e4,
    dmul_pref_e4,
    dmul_spec_e4,
    dmul_spec_class_e4,
    dmul_spec_sign_e4,
    dmul_spec_pay_e4,
    dmul_spec_flags_e4,
    dmul_chk_e6
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer DMUL_CLS_W = 3;
  localparam integer DMUL_DIG_BITS = 4;
  localparam integer DMUL_MULT_DIG = RDQ_DIG34 + 1;
  localparam integer DMUL_MULT_W = DMUL_DIG_BITS * DMUL_MULT_DIG;
  localparam integer DMUL_CNT_W = 6;
  localparam integer DMUL_SH_W = 7;
  localparam integer DMUL_NSH_W = 6;
  localparam integer DMUL_FLD_W = DMUL_DIG_BITS * (3 * RDQ_DIG34 + 2);
  localparam integer DMUL_FOLD_STEPS = 3;
  localparam integer DMUL_WIDE_W = RDQ_EXP_W + 2;

  // ---------------------------------------------------------------------------
  // Window placement
  // ---------------------------------------------------------------------------
  // The adder rounds at l = max(2, pref - exp, qmin - exp) and clamps l at
  // 35. A product far below qmin is moved down until qmin - exp is 35, and
  // the digits that leave go into sticky.
  localparam integer DMUL_LCASE = 2;
  localparam integer DMUL_LTOP = RDQ_WIN_DIG - 1;
  localparam integer DMUL_SUB_GAP = DMUL_LTOP - DMUL_LCASE;

  // A decimal64 product sits 18 digits higher in the product field
  localparam integer DMUL_D64_SKEW = RDQ_DIG34 - RDQ_DIG16;

  // Field digit of the leading product digit, less the operand digit count
  localparam integer DMUL_TOP_BASE = RDQ_DIG34 + DMUL_LCASE;

  // Digit 0 is taken in E2, so the run covers the other P - 1 digits
  localparam integer DMUL_ITER128_VALUE = RDQ_DIG34 - 2;
  localparam integer DMUL_ITER64_VALUE = RDQ_DIG16 - 2;
  localparam integer DMUL_SH_MAX_VALUE = (1 << DMUL_SH_W) - 1;

  localparam signed [DMUL_WIDE_W-1:0] DMUL_P128 = RDQ_DIG34[DMUL_WIDE_W-1:0];
  localparam signed [DMUL_WIDE_W-1:0] DMUL_P64 = RDQ_DIG16[DMUL_WIDE_W-1:0];
  localparam signed [DMUL_WIDE_W-1:0] DMUL_BIAS128 = RDQ_D128_BIAS[DMUL_WIDE_W-1:0];
  localparam signed [DMUL_WIDE_W-1:0] DMUL_BIAS64 = RDQ_D64_BIAS[DMUL_WIDE_W-1:0];
  localparam signed [DMUL_WIDE_W-1:0] DMUL_GAP = DMUL_SUB_GAP[DMUL_WIDE_W-1:0];
  localparam signed [DMUL_WIDE_W-1:0] DMUL_LCASE_W = DMUL_LCASE[DMUL_WIDE_W-1:0];
  localparam signed [DMUL_WIDE_W-1:0] DMUL_SKEW_W = DMUL_D64_SKEW[DMUL_WIDE_W-1:0];
  localparam signed [DMUL_WIDE_W-1:0] DMUL_TOP_W = DMUL_TOP_BASE[DMUL_WIDE_W-1:0];
  localparam signed [DMUL_WIDE_W-1:0] DMUL_SH_MAX = DMUL_SH_MAX_VALUE[DMUL_WIDE_W-1:0];
  localparam signed [DMUL_WIDE_W-1:0] DMUL_ZERO = 0;

  localparam [DMUL_CNT_W-1:0] DMUL_ITER128 = DMUL_ITER128_VALUE[DMUL_CNT_W-1:0];
  localparam [DMUL_CNT_W-1:0] DMUL_ITER64 = DMUL_ITER64_VALUE[DMUL_CNT_W-1:0];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire iss_valid_e2;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e2;
  input wire [RDQ_FMT_W-1:0] iss_format_e2;
  input wire [RDQ_RM_W-1:0] iss_rm_e2;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDQ_HOST_W-1:0] iss_host_e2;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire unp0_sign_e2;
  input wire [DMUL_CLS_W-1:0] unp0_class_e2;
  input wire [RDQ_COEF_W-1:0] unp0_coef_e2;
  input wire [RDQ_EXP_W-1:0] unp0_exp_e2;
  input wire [RDQ_LZC_W-1:0] unp0_lzc_e2;
  input wire unp1_sign_e2;
  input wire [DMUL_CLS_W-1:0] unp1_class_e2;
  input wire [RDQ_COEF_W-1:0] unp1_coef_e2;
  input wire [RDQ_EXP_W-1:0] unp1_exp_e2;
  input wire [RDQ_LZC_W-1:0] unp1_lzc_e2;

  input wire unp2_sign_e2;
  input wire [DMUL_CLS_W-1:0] unp2_class_e2;
  input wire [RDQ_COEF_W-1:0] unp2_coef_e2;
  input wire [RDQ_EXP_W-1:0] unp2_exp_e2;
  // The count of the addend is at most 34
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDQ_LZC_W-1:0] unp2_lzc_e2;
  /* verilator lint_on UNUSEDSIGNAL */

  // Binary fields are not used by the decimal unit
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDQ_BSIG_W-1:0] unp0_nsig_e2;
  input wire [RDQ_EXP_W-1:0] unp0_nexp_e2;
  input wire [RDQ_BSIG_W-1:0] unp1_nsig_e2;
  input wire [RDQ_EXP_W-1:0] unp1_nexp_e2;
  input wire [RDQ_BSIG_W-1:0] unp2_nsig_e2;
  input wire [RDQ_EXP_W-1:0] unp2_nexp_e2;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire iss_flush;

  output reg dmul_valid_e4;
  output reg [RDQ_WIN_W-1:0] dmul_sum_e4;
  output wire [RDQ_WIN_W-1:0] dmul_carry_e4;
  output wire dmul_cin_e4;
  output reg dmul_sticky_e4;
  output reg dmul_sign_e4;
  output reg [RDQ_EXP_W-1:0] dmul_exp_e4;
  output reg [RDQ_EXP_W-1:0] dmul_pref_e4;
  output reg dmul_spec_e4;
  output reg [DMUL_CLS_W-1:0] dmul_spec_class_e4;
  output reg dmul_spec_sign_e4;
  output reg [RDQ_COEF_W-1:0] dmul_spec_pay_e4;
  output reg [RDQ_FLAG_W-1:0] dmul_spec_flags_e4;
  output wire [1:0] dmul_chk_e6;

  genvar digit;

  // ===========================================================================
  // E2
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------
  wire dmul_d128_e2 = iss_format_e2 == RDQ_FMT_D128;
  wire dmul_d64_e2 = iss_format_e2 == RDQ_FMT_D64;
  wire dmul_start_e2 = iss_valid_e2 & (iss_opcode_e2 == RDQ_OP_MUL) &
      (dmul_d128_e2 | dmul_d64_e2) & ~iss_flush;
  wire fma_start_e2 = iss_valid_e2 & (iss_opcode_e2 == RDQ_OP_FMA) &
      (dmul_d128_e2 | dmul_d64_e2) & ~iss_flush;

  // ---------------------------------------------------------------------------
  // FMA operands, specials and addend placement
  // ---------------------------------------------------------------------------
  wire fma_d128;
  wire [RDQ_COEF_W-1:0] fma_mcand;
  wire [RDQ_COEF_W-1:0] fma_mplr;
  wire [DMUL_FLD_W-1:0] fma_ystar;
  wire fma_clamp;
  wire fma_prod_nz;
  wire fma_sub;
  wire fma_sign_p;
  wire fma_sign_a;
  wire fma_zero_sign;
  wire [RDQ_EXP_W-1:0] fma_pref;
  wire [RDQ_EXP_W-1:0] fma_base;
  wire [RDQ_EXP_W-DMUL_SH_W-1:0] fma_base_up;
  wire fma_floor;
  wire [DMUL_SH_W-1:0] fma_floor_pos;
  wire fma_spec;
  wire [DMUL_CLS_W-1:0] fma_spec_class;
  wire fma_spec_sign;
  wire [RDQ_COEF_W-1:0] fma_spec_pay;
  wire [RDQ_FLAG_W-1:0] fma_spec_flags;

  rdq_dmul_fma u_fma (
      .clk           (clk),
      .fma_start_e2  (fma_start_e2),
      .iss_format_e2 (iss_format_e2),
      .iss_rm_e2     (iss_rm_e2),
      .unp0_sign_e2  (unp0_sign_e2),
      .unp0_class_e2 (unp0_class_e2),
      .unp0_coef_e2  (unp0_coef_e2),
      .unp0_exp_e2   (unp0_exp_e2),
      .unp0_lzc_e2   (unp0_lzc_e2[DMUL_NSH_W-1:0]),
      .unp1_sign_e2  (unp1_sign_e2),
      .unp1_class_e2 (unp1_class_e2),
      .unp1_coef_e2  (unp1_coef_e2),
      .unp1_exp_e2   (unp1_exp_e2),
      .unp1_lzc_e2   (unp1_lzc_e2[DMUL_NSH_W-1:0]),
      .unp2_sign_e2  (unp2_sign_e2),
      .unp2_class_e2 (unp2_class_e2),
      .unp2_coef_e2  (unp2_coef_e2),
      .unp2_exp_e2   (unp2_exp_e2),
      .unp2_lzc_e2   (unp2_lzc_e2[DMUL_NSH_W-1:0]),
      .fma_d128      (fma_d128),
      .fma_mcand     (fma_mcand),
      .fma_mplr      (fma_mplr),
      .fma_ystar     (fma_ystar),
      .fma_clamp     (fma_clamp),
      .fma_prod_nz   (fma_prod_nz),
      .fma_sub       (fma_sub),
      .fma_sign_p    (fma_sign_p),
      .fma_sign_a    (fma_sign_a),
      .fma_zero_sign (fma_zero_sign),
      .fma_pref      (fma_pref),
      .fma_base      (fma_base),
      .fma_base_up   (fma_base_up),
      .fma_floor     (fma_floor),
      .fma_floor_pos (fma_floor_pos),
      .fma_spec      (fma_spec),
      .fma_spec_class(fma_spec_class),
      .fma_spec_sign (fma_spec_sign),
      .fma_spec_pay  (fma_spec_pay),
      .fma_spec_flags(fma_spec_flags)
  );

  // ---------------------------------------------------------------------------
  // Multiply start
  // ---------------------------------------------------------------------------
  // A multiply starts in E2. An FMA starts one cycle later, in its normalize
  // cycle, from the coefficients shifted by their leading-zero counts.
  reg dmul_norm;

  wire dmul_load = dmul_start_e2 | dmul_norm;
  wire dmul_load_d128 = dmul_norm ? fma_d128 : dmul_d128_e2;
  wire [RDQ_COEF_W-1:0] dmul_mcand_in = dmul_norm ? fma_mcand : unp0_coef_e2;
  wire [RDQ_COEF_W-1:0] dmul_mplr_in = dmul_norm ? fma_mplr : unp1_coef_e2;

  // ---------------------------------------------------------------------------
  // Special results
  // ---------------------------------------------------------------------------
  wire dmul_snan0_e2 = unp0_class_e2 == RDQ_CL_SNAN;
  wire dmul_snan1_e2 = unp1_class_e2 == RDQ_CL_SNAN;
  wire dmul_nan0_e2 = dmul_snan0_e2 | (unp0_class_e2 == RDQ_CL_QNAN);
  wire dmul_nan1_e2 = dmul_snan1_e2 | (unp1_class_e2 == RDQ_CL_QNAN);
  wire dmul_inf0_e2 = unp0_class_e2 == RDQ_CL_INF;
  wire dmul_inf1_e2 = unp1_class_e2 == RDQ_CL_INF;
  wire dmul_zero0_e2 = unp0_class_e2 == RDQ_CL_ZERO;
  wire dmul_zero1_e2 = unp1_class_e2 == RDQ_CL_ZERO;

  wire dmul_any_nan_e2 = dmul_nan0_e2 | dmul_nan1_e2;
  wire dmul_clash_e2 = ~dmul_any_nan_e2 &
      ((dmul_inf0_e2 & dmul_zero1_e2) | (dmul_zero0_e2 & dmul_inf1_e2));
  wire dmul_pick1_e2 = ~dmul_snan0_e2 & (dmul_snan1_e2 | ~dmul_nan0_e2);
  wire dmul_sign_e2 = unp0_sign_e2 ^ unp1_sign_e2;

  wire dmul_spec_e2 = dmul_any_nan_e2 | dmul_inf0_e2 | dmul_inf1_e2;
  wire [DMUL_CLS_W-1:0] dmul_spec_class_e2 = (dmul_any_nan_e2 | dmul_clash_e2) ? RDQ_CL_QNAN :
      RDQ_CL_INF;
  wire dmul_spec_sign_e2 = dmul_any_nan_e2 ? (dmul_pick1_e2 ? unp1_sign_e2 : unp0_sign_e2) :
      (~dmul_clash_e2 & dmul_sign_e2);
  wire [RDQ_COEF_W-1:0] dmul_spec_pay_e2 = ~dmul_any_nan_e2 ? {RDQ_COEF_W{1'b0}} :
      dmul_pick1_e2 ? unp1_coef_e2 : unp0_coef_e2;

  reg [RDQ_FLAG_W-1:0] dmul_spec_flags_e2;

  always @* begin
    dmul_spec_flags_e2 = {RDQ_FLAG_W{1'b0}};
    dmul_spec_flags_e2[RDQ_FLAG_NV] = dmul_snan0_e2 | dmul_snan1_e2 | dmul_clash_e2;
  end

  // ---------------------------------------------------------------------------
  // Carry-free multiples
  // ---------------------------------------------------------------------------
  wire [DMUL_MULT_W-1:0] dmul_x1_e2;
  wire [DMUL_MULT_W-1:0] dmul_x2_e2;
  wire [DMUL_MULT_W-1:0] dmul_x4_e2;
  wire [DMUL_MULT_W-1:0] dmul_x5_e2;
  wire [DMUL_MULT_W-1:0] dmul_x8_e2;

  rdq_dmul_mult u_mult (
      .mult_x (dmul_mcand_in),
      .mult_x1(dmul_x1_e2),
      .mult_x2(dmul_x2_e2),
      .mult_x4(dmul_x4_e2),
      .mult_x5(dmul_x5_e2),
      .mult_x8(dmul_x8_e2)
  );

  // ---------------------------------------------------------------------------
  // First multiplier digit
  // ---------------------------------------------------------------------------
  // Digit 0 adds at most two carry-free multiples, position by position, into
  // the accumulator's carry-save form. The multiples that need a carry-propagate
  // add are formed in the next cycle, so none of them is on the E2 path.
  wire [DMUL_DIG_BITS-1:0] dmul_first_e2 = dmul_mplr_in[DMUL_DIG_BITS-1:0];
  reg  [  DMUL_MULT_W-1:0] dmul_first_a_e2;
  reg  [  DMUL_MULT_W-1:0] dmul_first_b_e2;

  always @* begin
    dmul_first_a_e2 = {DMUL_MULT_W{1'b0}};
    dmul_first_b_e2 = {DMUL_MULT_W{1'b0}};
    case (dmul_first_e2)
      4'd1: dmul_first_a_e2 = dmul_x1_e2;
      4'd2: dmul_first_a_e2 = dmul_x2_e2;
      4'd3: begin
        dmul_first_a_e2 = dmul_x2_e2;
        dmul_first_b_e2 = dmul_x1_e2;
      end
      4'd4: dmul_first_a_e2 = dmul_x4_e2;
      4'd5: dmul_first_a_e2 = dmul_x5_e2;
      4'd6: begin
        dmul_first_a_e2 = dmul_x4_e2;
        dmul_first_b_e2 = dmul_x2_e2;
      end
      4'd7: begin
        dmul_first_a_e2 = dmul_x5_e2;
        dmul_first_b_e2 = dmul_x2_e2;
      end
      4'd8: dmul_first_a_e2 = dmul_x8_e2;
      4'd9: begin
        dmul_first_a_e2 = dmul_x5_e2;
        dmul_first_b_e2 = dmul_x4_e2;
      end
      default: ;
    endcase
  end

  wire [  DMUL_MULT_W-1:0] dmul_first_sum_e2;
  wire [DMUL_MULT_DIG-1:0] dmul_first_carry_e2;

  generate
    for (digit = 0; digit < DMUL_MULT_DIG; digit = digit + 1) begin : g_first
      wire [DMUL_DIG_BITS:0] total = {1'b0, dmul_first_a_e2[digit*DMUL_DIG_BITS+:DMUL_DIG_BITS]} +
          {1'b0, dmul_first_b_e2[digit*DMUL_DIG_BITS+:DMUL_DIG_BITS]};
      wire wrap = total >= 5'd10;
      wire [DMUL_DIG_BITS-1:0] fixed = total[DMUL_DIG_BITS-1:0] + 4'd6;

      assign dmul_first_carry_e2[digit] = wrap;
      assign dmul_first_sum_e2[digit*DMUL_DIG_BITS+:DMUL_DIG_BITS] = wrap ? fixed :
          total[DMUL_DIG_BITS-1:0];
    end
  endgenerate

  // The multiple of digit 0 is below 10^35, so its top position never carries.
  /* verilator lint_off UNUSEDSIGNAL */
  wire dmul_first_top_carry = dmul_first_carry_e2[DMUL_MULT_DIG-1];
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Iterations
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  // The FMA's fold cycles take the place of the window cycle, which is its
  // first fold cycle. dmul_fma marks the operation in the unit.
  reg dmul_sums;
  reg dmul_run;
  reg dmul_last;
  reg dmul_fma;
  reg [DMUL_FOLD_STEPS-1:0] dmul_fold;
  reg [DMUL_CNT_W-1:0] dmul_count;

  wire dmul_run_done = dmul_run & (dmul_count == {DMUL_CNT_W{1'b0}});
  wire dmul_fold_load = dmul_last & dmul_fma;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmul_norm  <= 1'b0;
      dmul_sums  <= 1'b0;
      dmul_run   <= 1'b0;
      dmul_last  <= 1'b0;
      dmul_fold  <= {DMUL_FOLD_STEPS{1'b0}};
      dmul_count <= {DMUL_CNT_W{1'b0}};
    end else if (iss_flush) begin
      dmul_norm  <= 1'b0;
      dmul_sums  <= 1'b0;
      dmul_run   <= 1'b0;
      dmul_last  <= 1'b0;
      dmul_fold  <= {DMUL_FOLD_STEPS{1'b0}};
      dmul_count <= {DMUL_CNT_W{1'b0}};
    end else if (dmul_load) begin
      dmul_norm  <= 1'b0;
      dmul_sums  <= 1'b1;
      dmul_run   <= 1'b0;
      dmul_last  <= 1'b0;
      dmul_fold  <= {DMUL_FOLD_STEPS{1'b0}};
      dmul_count <= dmul_load_d128 ? DMUL_ITER128 : DMUL_ITER64;
    end else begin
      dmul_norm  <= fma_start_e2;
      dmul_sums  <= 1'b0;
      dmul_run   <= dmul_sums | (dmul_run & ~dmul_run_done);
      dmul_last  <= dmul_run_done;
      dmul_fold  <= {dmul_fold[DMUL_FOLD_STEPS-2:0], dmul_fold_load};
      dmul_count <= dmul_run ? dmul_count - 1'b1 : dmul_count;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmul_fma <= 1'b0;
    end else if (dmul_start_e2 | fma_start_e2) begin
      dmul_fma <= fma_start_e2;
    end
  end

  // ---------------------------------------------------------------------------
  // Operand registers
  // ---------------------------------------------------------------------------
  reg [DMUL_MULT_W-1:0] dmul_x1;
  reg [DMUL_MULT_W-1:0] dmul_x2;
  reg [DMUL_MULT_W-1:0] dmul_x3;
  reg [DMUL_MULT_W-1:0] dmul_x4;
  reg [DMUL_MULT_W-1:0] dmul_x5;
  reg [DMUL_MULT_W-1:0] dmul_x6;
  reg [DMUL_MULT_W-1:0] dmul_x7;
  reg [DMUL_MULT_W-1:0] dmul_x8;
  reg [DMUL_MULT_W-1:0] dmul_x9;
  reg dmul_sign;
  reg dmul_d128;
  reg [RDQ_EXP_W-1:0] dmul_exp0;
  reg [RDQ_EXP_W-1:0] dmul_exp1;
  reg [RDQ_LZC_W-1:0] dmul_lzc0;
  reg [RDQ_LZC_W-1:0] dmul_lzc1;
  reg dmul_spec;
  reg [DMUL_CLS_W-1:0] dmul_spec_class;
  reg dmul_spec_sign;
  reg [RDQ_COEF_W-1:0] dmul_spec_pay;
  reg [RDQ_FLAG_W-1:0] dmul_spec_flags;

  always @(posedge clk) begin
    if (dmul_load) begin
      dmul_x1 <= dmul_x1_e2;
      dmul_x2 <= dmul_x2_e2;
      dmul_x4 <= dmul_x4_e2;
      dmul_x5 <= dmul_x5_e2;
      dmul_x8 <= dmul_x8_e2;
    end
  end

  always @(posedge clk) begin
    if (dmul_start_e2) begin
      dmul_sign       <= dmul_sign_e2;
      dmul_d128       <= dmul_d128_e2;
      dmul_exp0       <= unp0_exp_e2;
      dmul_exp1       <= unp1_exp_e2;
      dmul_lzc0       <= unp0_lzc_e2;
      dmul_lzc1       <= unp1_lzc_e2;
      dmul_spec       <= dmul_spec_e2;
      dmul_spec_class <= dmul_spec_class_e2;
      dmul_spec_sign  <= dmul_spec_sign_e2;
      dmul_spec_pay   <= dmul_spec_pay_e2;
      dmul_spec_flags <= dmul_spec_flags_e2;
    end
  end

  // ---------------------------------------------------------------------------
  // Multiples with carries
  // ---------------------------------------------------------------------------
  wire [DMUL_MULT_W-1:0] dmul_x3_sum;
  wire [DMUL_MULT_W-1:0] dmul_x6_sum;
  wire [DMUL_MULT_W-1:0] dmul_x7_sum;
  wire [DMUL_MULT_W-1:0] dmul_x9_sum;

  rdq_dmul_sums u_sums (
      .sums_x1(dmul_x1),
      .sums_x2(dmul_x2),
      .sums_x4(dmul_x4),
      .sums_x5(dmul_x5),
      .sums_x3(dmul_x3_sum),
      .sums_x6(dmul_x6_sum),
      .sums_x7(dmul_x7_sum),
      .sums_x9(dmul_x9_sum)
  );

  always @(posedge clk) begin
    if (dmul_sums) begin
      dmul_x3 <= dmul_x3_sum;
      dmul_x6 <= dmul_x6_sum;
      dmul_x7 <= dmul_x7_sum;
      dmul_x9 <= dmul_x9_sum;
    end
  end

  // ---------------------------------------------------------------------------
  // Window placement
  // ---------------------------------------------------------------------------
  // The product has nd = P - lzc0 + P - lzc1 digits or one fewer. With the
  // leading digit at window position P + 1 the shift of product digit 0 to
  // window position 2 is nd - P, at least 0 so that a short product stays
  // exact at its preferred exponent, and at least qmin - q - 33 so that the
  // subnormal round position stays inside the window. The fine step for the
  // shorter product is taken in the window cycle. The placement is worked
  // out from the held operand fields during the iterations, which keeps it
  // out of E2. It takes two of those cycles, because the sums and the
  // compares do not fit one together. Every run has at least 15, and the
  // held fields stay put until the window cycle.
  wire signed [DMUL_WIDE_W-1:0] dmul_exp0_wide = {2'b00, dmul_exp0};
  wire signed [DMUL_WIDE_W-1:0] dmul_exp1_wide = {2'b00, dmul_exp1};
  wire signed [DMUL_WIDE_W-1:0] dmul_lzc0_wide = {{(DMUL_WIDE_W - RDQ_LZC_W) {1'b0}}, dmul_lzc0};
  wire signed [DMUL_WIDE_W-1:0] dmul_lzc1_wide = {{(DMUL_WIDE_W - RDQ_LZC_W) {1'b0}}, dmul_lzc1};
  wire signed [DMUL_WIDE_W-1:0] dmul_bias = dmul_d128 ? DMUL_BIAS128 : DMUL_BIAS64;
  wire signed [DMUL_WIDE_W-1:0] dmul_prec = dmul_d128 ? DMUL_P128 : DMUL_P64;

  // Placement sums
  wire [RDQ_EXP_W-1:0] dmul_q_sum = dmul_exp0 + dmul_exp1 - {dmul_bias[RDQ_EXP_W-2:0], 1'b0};
  wire signed [DMUL_WIDE_W-1:0] dmul_long_sum = dmul_prec - dmul_lzc0_wide - dmul_lzc1_wide;
  wire signed [DMUL_WIDE_W-1:0] dmul_tiny_sum = dmul_bias - dmul_exp0_wide - dmul_exp1_wide -
      DMUL_GAP;

  reg [RDQ_EXP_W-1:0] dmul_q;
  reg signed [DMUL_WIDE_W-1:0] dmul_long;
  reg signed [DMUL_WIDE_W-1:0] dmul_tiny;

  always @(posedge clk) begin
    if (dmul_run) begin
      dmul_q    <= dmul_q_sum;
      dmul_long <= dmul_long_sum;
      dmul_tiny <= dmul_tiny_sum;
    end
  end

  // Placement compares
  wire signed [DMUL_WIDE_W-1:0] dmul_floor = (dmul_tiny > DMUL_ZERO) ? dmul_tiny : DMUL_ZERO;
  wire dmul_long_wins = dmul_long > dmul_floor;
  wire signed [DMUL_WIDE_W-1:0] dmul_down = dmul_long_wins ? dmul_long : dmul_floor;

  wire [RDQ_EXP_W-1:0] dmul_exp_place = dmul_q + dmul_down[RDQ_EXP_W-1:0] -
      DMUL_LCASE_W[RDQ_EXP_W-1:0];
  wire signed [DMUL_WIDE_W-1:0] dmul_field_sh = dmul_d128 ? dmul_down : dmul_down + DMUL_SKEW_W;
  wire [DMUL_SH_W-1:0] dmul_shift_place = (dmul_field_sh > DMUL_SH_MAX) ?
      DMUL_SH_MAX[DMUL_SH_W-1:0] : dmul_field_sh[DMUL_SH_W-1:0];
  wire [DMUL_SH_W-1:0] dmul_top_place = dmul_long[DMUL_SH_W-1:0] + DMUL_TOP_W[DMUL_SH_W-1:0];

  reg [RDQ_EXP_W-1:0] dmul_pref;
  reg [RDQ_EXP_W-1:0] dmul_exp;
  reg [DMUL_SH_W-1:0] dmul_shift;
  reg [DMUL_SH_W-1:0] dmul_top;
  reg dmul_fine;

  always @(posedge clk) begin
    if (dmul_run) begin
      dmul_pref  <= dmul_q;
      dmul_exp   <= dmul_exp_place;
      dmul_shift <= dmul_shift_place;
      dmul_top   <= dmul_top_place;
      dmul_fine  <= dmul_long_wins;
    end
  end

  // ---------------------------------------------------------------------------
  // Multiple select
  // ---------------------------------------------------------------------------
  reg [ RDQ_COEF_W-1:0] dmul_mplr;
  reg [DMUL_MULT_W-1:0] dmul_multiple;

  always @* begin
    case (dmul_mplr[DMUL_DIG_BITS-1:0])
      4'd1:    dmul_multiple = dmul_x1;
      4'd2:    dmul_multiple = dmul_x2;
      4'd3:    dmul_multiple = dmul_x3;
      4'd4:    dmul_multiple = dmul_x4;
      4'd5:    dmul_multiple = dmul_x5;
      4'd6:    dmul_multiple = dmul_x6;
      4'd7:    dmul_multiple = dmul_x7;
      4'd8:    dmul_multiple = dmul_x8;
      4'd9:    dmul_multiple = dmul_x9;
      default: dmul_multiple = {DMUL_MULT_W{1'b0}};
    endcase
  end

  // ---------------------------------------------------------------------------
  // Carry-save add and digit retire
  // ---------------------------------------------------------------------------
  // Each position holds a BCD digit and a carry of weight one, so a digit of
  // the sum is at most 9 + 1 + 9 and its carry goes to the next position
  // only. Position 0 takes no carry from below, so its digit is final and is
  // shifted into the low half of the product.
  reg [RDQ_COEF_W-1:0] dmul_acc_sum;
  reg [RDQ_DIG34-1:0] dmul_acc_carry;
  reg [RDQ_COEF_W-1:0] dmul_low;

  wire [DMUL_MULT_W-1:0] dmul_new_sum;
  wire [DMUL_MULT_DIG-1:0] dmul_new_carry;

  generate
    for (digit = 0; digit < DMUL_MULT_DIG; digit = digit + 1) begin : g_csa
      wire [DMUL_DIG_BITS-1:0] held_sum;
      wire held_carry;

      if (digit < RDQ_DIG34) begin : g_held
        assign held_sum   = dmul_acc_sum[digit*DMUL_DIG_BITS+:DMUL_DIG_BITS];
        assign held_carry = dmul_acc_carry[digit];
      end else begin : g_top
        assign held_sum   = {DMUL_DIG_BITS{1'b0}};
        assign held_carry = 1'b0;
      end

      wire [DMUL_DIG_BITS:0] total = {1'b0, held_sum} +
          {1'b0, dmul_multiple[digit*DMUL_DIG_BITS+:DMUL_DIG_BITS]} + {4'b0000, held_carry};
      wire wrap = total >= 5'd10;
      wire [DMUL_DIG_BITS-1:0] fixed = total[DMUL_DIG_BITS-1:0] + 4'd6;

      assign dmul_new_carry[digit] = wrap;
      assign dmul_new_sum[digit*DMUL_DIG_BITS+:DMUL_DIG_BITS] = wrap ? fixed :
          total[DMUL_DIG_BITS-1:0];
    end
  endgenerate

  // The top position never carries out, because the running sum stays below
  // 10^35.
  /* verilator lint_off UNUSEDSIGNAL */
  wire dmul_top_carry = dmul_new_carry[DMUL_MULT_DIG-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (dmul_load) begin
      dmul_mplr <= {{DMUL_DIG_BITS{1'b0}}, dmul_mplr_in[RDQ_COEF_W-1:DMUL_DIG_BITS]};
      dmul_acc_sum <= dmul_first_sum_e2[DMUL_MULT_W-1:DMUL_DIG_BITS];
      dmul_acc_carry <= dmul_first_carry_e2[RDQ_DIG34-1:0];
      dmul_low <= {dmul_first_sum_e2[DMUL_DIG_BITS-1:0], {(RDQ_COEF_W - DMUL_DIG_BITS) {1'b0}}};
    end else if (dmul_run) begin
      dmul_mplr      <= {{DMUL_DIG_BITS{1'b0}}, dmul_mplr[RDQ_COEF_W-1:DMUL_DIG_BITS]};
      dmul_acc_sum   <= dmul_new_sum[DMUL_MULT_W-1:DMUL_DIG_BITS];
      dmul_acc_carry <= dmul_new_carry[RDQ_DIG34-1:0];
      dmul_low       <= {dmul_new_sum[DMUL_DIG_BITS-1:0], dmul_low[RDQ_COEF_W-1:DMUL_DIG_BITS]};
    end
  end

  // ===========================================================================
  // Window cycle
  // ===========================================================================
  wire [RDQ_WIN_W-1:0] dmul_win_digits;
  wire dmul_win_sticky;
  wire dmul_win_adjust;

  rdq_dmul_win u_win (
      .win_acc_sum  (dmul_acc_sum),
      .win_acc_carry(dmul_acc_carry),
      .win_low      (dmul_low),
      .win_shift    (dmul_shift),
      .win_top      (dmul_top),
      .win_fine     (dmul_fine),
      .win_digits   (dmul_win_digits),
      .win_sticky   (dmul_win_sticky),
      .win_adjust   (dmul_win_adjust)
  );

  wire [RDQ_EXP_W-1:0] dmul_exp_down = dmul_exp - 1'b1;

  // ===========================================================================
  // FMA fold cycles
  // ===========================================================================
  wire [RDQ_WIN_W-1:0] fold_digits;
  wire fold_sticky;
  wire fold_sign;
  wire [RDQ_EXP_W-1:0] fold_exp;
  wire [DMUL_FLD_W-1:0] fold_sum;
  wire fold_sum_carry;
  wire fold_node_diff;

  rdq_dmul_fold u_fold (
      .clk           (clk),
      .fold_load     (dmul_fold_load),
      .fold_acc_sum  (dmul_acc_sum),
      .fold_acc_carry(dmul_acc_carry),
      .fold_low      (dmul_low),
      .fold_d128     (fma_d128),
      .fold_ystar    (fma_ystar),
      .fold_clamp    (fma_clamp),
      .fold_prod_nz  (fma_prod_nz),
      .fold_sub      (fma_sub),
      .fold_sign_p   (fma_sign_p),
      .fold_sign_a   (fma_sign_a),
      .fold_zero_sign(fma_zero_sign),
      .fold_base     (fma_base),
      .fold_base_up  (fma_base_up),
      .fold_floor    (fma_floor),
      .fold_floor_pos(fma_floor_pos),
      .fold_digits   (fold_digits),
      .fold_sticky   (fold_sticky),
      .fold_sign     (fold_sign),
      .fold_exp      (fold_exp),
      .fold_sum      (fold_sum),
      .fold_sum_carry(fold_sum_carry),
      .fold_node_diff(fold_node_diff)
  );

  // ---------------------------------------------------------------------------
  // Result select
  // ---------------------------------------------------------------------------
  wire dmul_done = dmul_fma ? dmul_fold[DMUL_FOLD_STEPS-1] : dmul_last;
  wire dmul_out = dmul_done & ~iss_flush;
  wire dmul_res_spec = dmul_fma ? fma_spec : dmul_spec;
  wire dmul_out_finite = dmul_out & ~dmul_res_spec;

  wire [RDQ_WIN_W-1:0] dmul_res_digits = dmul_fma ? fold_digits : dmul_win_digits;
  wire dmul_res_sticky = dmul_fma ? fold_sticky : dmul_win_sticky;
  wire dmul_res_sign = dmul_fma ? (~fma_spec & fold_sign) : dmul_sign;
  wire [RDQ_EXP_W-1:0] dmul_res_exp = dmul_fma ? fold_exp :
      dmul_win_adjust ? dmul_exp_down : dmul_exp;
  wire [RDQ_EXP_W-1:0] dmul_res_pref = dmul_fma ? fma_pref : dmul_pref;
  wire [DMUL_CLS_W-1:0] dmul_res_class = dmul_fma ? fma_spec_class : dmul_spec_class;
  wire dmul_res_spec_sign = dmul_fma ? fma_spec_sign : dmul_spec_sign;
  wire [RDQ_COEF_W-1:0] dmul_res_pay = dmul_fma ? fma_spec_pay : dmul_spec_pay;
  wire [RDQ_FLAG_W-1:0] dmul_res_flags = dmul_fma ? fma_spec_flags : dmul_spec_flags;

  // ---------------------------------------------------------------------------
  // Hand-over registers
  // ---------------------------------------------------------------------------
  // Every field is zero outside the result cycle, because the top ORs the
  // engine bundles together.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmul_valid_e4      <= 1'b0;
      dmul_sticky_e4     <= 1'b0;
      dmul_sign_e4       <= 1'b0;
      dmul_spec_e4       <= 1'b0;
      dmul_spec_class_e4 <= {DMUL_CLS_W{1'b0}};
      dmul_spec_sign_e4  <= 1'b0;
      dmul_spec_flags_e4 <= {RDQ_FLAG_W{1'b0}};
    end else begin
      dmul_valid_e4      <= dmul_out;
      dmul_sticky_e4     <= dmul_out_finite & dmul_res_sticky;
      dmul_sign_e4       <= dmul_out & dmul_res_sign;
      dmul_spec_e4       <= dmul_out & dmul_res_spec;
      dmul_spec_class_e4 <= dmul_out ? dmul_res_class : {DMUL_CLS_W{1'b0}};
      dmul_spec_sign_e4  <= dmul_out & dmul_res_spec_sign;
      dmul_spec_flags_e4 <= dmul_out ? dmul_res_flags : {RDQ_FLAG_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    dmul_sum_e4      <= dmul_out_finite ? dmul_res_digits : {RDQ_WIN_W{1'b0}};
    dmul_exp_e4      <= dmul_out ? dmul_res_exp : {RDQ_EXP_W{1'b0}};
    dmul_pref_e4     <= dmul_out ? dmul_res_pref : {RDQ_EXP_W{1'b0}};
    dmul_spec_pay_e4 <= dmul_out ? dmul_res_pay : {RDQ_COEF_W{1'b0}};
  end

  // ===========================================================================
  // Residue checks
  // ===========================================================================
  // The lane select of the load cycle leaves out the flush, which comes late
  // in the cycle. A load that the flush cancels only writes the operand
  // residues, which no check reads before the next load.
  wire dmul_take_y = dmul_run & (dmul_count == {{(DMUL_CNT_W - 1) {1'b0}}, 1'b1});
  wire dmul_load_early = (iss_valid_e2 & (iss_opcode_e2 == RDQ_OP_MUL) &
      (dmul_d128_e2 | dmul_d64_e2)) | dmul_norm;

  rdq_dmul_res u_res (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_flush    (iss_flush),
      .res_load     (dmul_load_early),
      .res_mcand    (dmul_mcand_in),
      .res_mplr     (dmul_mplr_in),
      .res_run      (dmul_run),
      .res_digit    (dmul_mplr[DMUL_DIG_BITS-1:0]),
      .res_rest     (dmul_mplr),
      .res_take_y   (dmul_take_y),
      .res_last_run (dmul_run_done),
      .res_last     (dmul_last),
      .res_fma      (dmul_fma),
      .res_fold_out (dmul_fold[DMUL_FOLD_STEPS-1]),
      .res_valid_e4 (dmul_valid_e4),
      .res_x1       (dmul_x1),
      .res_x2       (dmul_x2),
      .res_x3       (dmul_x3),
      .res_x4       (dmul_x4),
      .res_x5       (dmul_x5),
      .res_x6       (dmul_x6),
      .res_x7       (dmul_x7),
      .res_x8       (dmul_x8),
      .res_x9       (dmul_x9),
      .res_acc_sum  (dmul_acc_sum),
      .res_acc_carry(dmul_acc_carry),
      .res_low      (dmul_low),
      .res_ystar    (fma_ystar),
      .res_clamp    (fma_clamp),
      .res_prod_nz  (fma_prod_nz),
      .res_sub      (fma_sub),
      .res_cout     (fold_sum_carry),
      .res_mag      (fold_sum),
      .res_node_diff(fold_node_diff),
      .res_chk_e6   (dmul_chk_e6)
  );

  // The window is fully resolved, so no carry-save half or carry-in is sent.
  assign dmul_carry_e4 = {RDQ_WIN_W{1'b0}};
  assign dmul_cin_e4   = 1'b0;

endmodule
