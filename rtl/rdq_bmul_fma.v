// ============================================================================
// rdq_bmul_fma.v : addend alignment and fold cycles of the multiplier
// ============================================================================
module rdq_bmul_fma (
    clk,
    rst_n,
    iss_flush,
    fma_start_e2,
    fma_rm_e2,
    fma_sign0_e2,
    fma_sign1_e2,
    fma_sign2_e2,
    fma_class0_e2,
    fma_class1_e2,
    fma_class2_e2,
    fma_nexp0_e2,
    fma_nexp1_e2,
    fma_nexp2_e2,
    fma_nsig2_e2,
    fma_load,
    fma_product,
    fma_done,
    fma_win,
    fma_sticky,
    fma_sign,
    fma_exp,
    fma_spec,
    fma_spec_class,
    fma_spec_sign,
    fma_spec_flags,
    fma_prod_r,
    fma_chk_e6
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer FMA_CLS_W = 3;
  localparam integer FMA_PROD_W = 2 * RDQ_BSIG_W;

  // The field holds 3p + 2 bits above one sticky bit. The product sits
  // at bits 226:1 and the addend up to p + 2 bits above it.
  localparam integer FMA_FIELD_W = 3 * RDQ_BSIG_W + 2;
  localparam integer FMA_SUM_W = FMA_FIELD_W + 1;
  localparam integer FMA_ADD_W = FMA_SUM_W + 1;
  localparam integer FMA_LOW_W = 171;
  localparam integer FMA_HIGH_W = FMA_ADD_W - FMA_LOW_W;
  localparam integer FMA_TOP_PAD = FMA_SUM_W - FMA_PROD_W - 1;

  // Addend shifter: the significand enters above the field and moves
  // right by 229 - la, where la is the field position of its lsb.
  localparam integer FMA_TOP_LSB = FMA_FIELD_W - RDQ_BSIG_W + 1;
  localparam integer FMA_ZERO_LSB = FMA_PROD_W - RDQ_BSIG_W + 1;
  localparam integer FMA_SHV_W = FMA_SUM_W + RDQ_BSIG_W;
  localparam integer FMA_RSH_W = 9;
  localparam integer FMA_RSH_MAX = FMA_SUM_W;

  // Window shifter over {M, 144 zeros}, index u = s + 143 of the bit below
  // window position 0
  localparam integer FMA_LZC_W = 9;
  localparam integer FMA_WSH_W = FMA_SUM_W + RDQ_WIN_W;
  localparam integer FMA_USH_W = 10;
  localparam integer FMA_USH_MAX = 1023;
  localparam integer FMA_LEAD_POS = RDQ_WIN_W - 2;

  localparam integer FMA_EXP_W = 19;
  localparam integer FMA_POFF_VALUE = 2 * RDQ_B128_BIAS + 2 * (RDQ_BSIG_W - 1) + 1;
  localparam integer FMA_COFF_VALUE = RDQ_B128_BIAS + RDQ_BSIG_W - 1;
  localparam integer FMA_RSH_OFF_VALUE = FMA_TOP_LSB - RDQ_B128_BIAS - RDQ_BSIG_W;
  localparam signed [FMA_EXP_W-1:0] FMA_POFF = FMA_POFF_VALUE[FMA_EXP_W-1:0];
  localparam signed [FMA_EXP_W-1:0] FMA_COFF = FMA_COFF_VALUE[FMA_EXP_W-1:0];
  localparam signed [FMA_EXP_W-1:0] FMA_RSH_OFF = FMA_RSH_OFF_VALUE[FMA_EXP_W-1:0];
  localparam signed [FMA_EXP_W-1:0] FMA_TOP_LSB_S = FMA_TOP_LSB[FMA_EXP_W-1:0];
  localparam signed [FMA_EXP_W-1:0] FMA_ZERO_LSB_S = FMA_ZERO_LSB[FMA_EXP_W-1:0];
  localparam signed [FMA_EXP_W-1:0] FMA_RSH_MAX_S = FMA_RSH_MAX[FMA_EXP_W-1:0];
  localparam signed [FMA_EXP_W-1:0] FMA_LEAD_S = FMA_LEAD_POS[FMA_EXP_W-1:0];
  localparam integer FMA_USH_OFF_VALUE = FMA_LEAD_POS + 1;
  localparam signed [FMA_EXP_W-1:0] FMA_USH_OFF = FMA_USH_OFF_VALUE[FMA_EXP_W-1:0];
  localparam signed [FMA_EXP_W-1:0] FMA_USH_MAX_S = FMA_USH_MAX[FMA_EXP_W-1:0];
  localparam signed [FMA_EXP_W-1:0] FMA_ONE_S = 1;

  // Lowest window exponent: round position l = 30 at the subnormal unit
  localparam integer FMA_EMIN_VALUE = 1 - RDQ_B128_BIAS - (RDQ_BSIG_W - 1) - 30;
  localparam signed [FMA_EXP_W-1:0] FMA_EMIN = FMA_EMIN_VALUE[FMA_EXP_W-1:0];

  // Window exponents above 16241 always overflow, and the rounder only
  // takes exponents up to there
  localparam integer FMA_HUGE_VALUE = RDQ_B128_EMAXB - RDQ_B128_BIAS - (RDQ_WIN_W - 2);
  localparam signed [FMA_EXP_W-1:0] FMA_HUGE = FMA_HUGE_VALUE[FMA_EXP_W-1:0];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire iss_flush;

  input wire fma_start_e2;
  input wire [RDQ_RM_W-1:0] fma_rm_e2;
  input wire fma_sign0_e2;
  input wire fma_sign1_e2;
  input wire fma_sign2_e2;
  input wire [FMA_CLS_W-1:0] fma_class0_e2;
  input wire [FMA_CLS_W-1:0] fma_class1_e2;
  input wire [FMA_CLS_W-1:0] fma_class2_e2;
  input wire [RDQ_EXP_W-1:0] fma_nexp0_e2;
  input wire [RDQ_EXP_W-1:0] fma_nexp1_e2;
  input wire [RDQ_EXP_W-1:0] fma_nexp2_e2;
  input wire [RDQ_BSIG_W-1:0] fma_nsig2_e2;

  input wire fma_load;
  input wire [FMA_PROD_W-1:0] fma_product;

  output wire fma_done;
  output reg [RDQ_WIN_W-1:0] fma_win;
  output reg fma_sticky;
  output wire fma_sign;
  output reg [RDQ_EXP_W-1:0] fma_exp;
  output wire fma_spec;
  output wire [FMA_CLS_W-1:0] fma_spec_class;
  output wire fma_spec_sign;
  output wire [RDQ_FLAG_W-1:0] fma_spec_flags;
  input wire [3:0] fma_prod_r;
  output wire fma_chk_e6;

  // ===========================================================================
  // E2: specials and addend alignment
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Special operands
  // ---------------------------------------------------------------------------
  wire fma_snan0_e2 = fma_class0_e2 == RDQ_CL_SNAN;
  wire fma_snan1_e2 = fma_class1_e2 == RDQ_CL_SNAN;
  wire fma_snan2_e2 = fma_class2_e2 == RDQ_CL_SNAN;
  wire fma_nan0_e2 = fma_snan0_e2 | (fma_class0_e2 == RDQ_CL_QNAN);
  wire fma_nan1_e2 = fma_snan1_e2 | (fma_class1_e2 == RDQ_CL_QNAN);
  wire fma_nan2_e2 = fma_snan2_e2 | (fma_class2_e2 == RDQ_CL_QNAN);
  wire fma_inf0_e2 = fma_class0_e2 == RDQ_CL_INF;
  wire fma_inf1_e2 = fma_class1_e2 == RDQ_CL_INF;
  wire fma_inf2_e2 = fma_class2_e2 == RDQ_CL_INF;
  wire fma_zero0_e2 = fma_class0_e2 == RDQ_CL_ZERO;
  wire fma_zero1_e2 = fma_class1_e2 == RDQ_CL_ZERO;
  wire fma_zero2_e2 = fma_class2_e2 == RDQ_CL_ZERO;

  wire fma_sign_p_e2 = fma_sign0_e2 ^ fma_sign1_e2;
  wire fma_sub_e2 = fma_sign_p_e2 ^ fma_sign2_e2;
  wire fma_any_nan_e2 = fma_nan0_e2 | fma_nan1_e2 | fma_nan2_e2;
  wire fma_inf_zero_e2 = (fma_inf0_e2 & fma_zero1_e2) | (fma_inf1_e2 & fma_zero0_e2);
  wire fma_inf_p_e2 = fma_inf0_e2 | fma_inf1_e2;
  wire fma_inf_diff_e2 = ~fma_any_nan_e2 & fma_inf_p_e2 & fma_inf2_e2 & fma_sub_e2;
  wire fma_invalid_e2 = fma_snan0_e2 | fma_snan1_e2 | fma_snan2_e2 | fma_inf_zero_e2 | fma_inf_diff_e2;
  wire fma_qnan_e2 = fma_any_nan_e2 | fma_inf_zero_e2 | fma_inf_diff_e2;
  wire fma_spec_e2 = fma_qnan_e2 | fma_inf_p_e2 | fma_inf2_e2;
  wire [FMA_CLS_W-1:0] fma_spec_class_e2 = fma_qnan_e2 ? RDQ_CL_QNAN : RDQ_CL_INF;
  wire fma_spec_sign_e2 = ~fma_qnan_e2 & (fma_inf_p_e2 ? fma_sign_p_e2 : fma_sign2_e2);

  // ---------------------------------------------------------------------------
  // Exponents
  // ---------------------------------------------------------------------------
  wire signed [FMA_EXP_W-1:0] fma_wide0_e2 = {
    {(FMA_EXP_W - RDQ_EXP_W) {fma_nexp0_e2[RDQ_EXP_W-1]}}, fma_nexp0_e2
  };
  wire signed [FMA_EXP_W-1:0] fma_wide1_e2 = {
    {(FMA_EXP_W - RDQ_EXP_W) {fma_nexp1_e2[RDQ_EXP_W-1]}}, fma_nexp1_e2
  };
  wire signed [FMA_EXP_W-1:0] fma_wide2_e2 = {
    {(FMA_EXP_W - RDQ_EXP_W) {fma_nexp2_e2[RDQ_EXP_W-1]}}, fma_nexp2_e2
  };

  // Exponents of field bit 0 with the product in place, and of the
  // addend lsb
  wire signed [FMA_EXP_W-1:0] fma_pexp_e2 = fma_wide0_e2 + fma_wide1_e2 - FMA_POFF;
  wire signed [FMA_EXP_W-1:0] fma_cexp_e2 = fma_wide2_e2 - FMA_COFF;
  wire signed [FMA_EXP_W-1:0] fma_rsh_e2 = fma_wide0_e2 + fma_wide1_e2 - fma_wide2_e2 + FMA_RSH_OFF;

  wire fma_pzero_e2 = fma_zero0_e2 | fma_zero1_e2;
  wire fma_dom_e2 = ~fma_pzero_e2 & ~fma_zero2_e2 & (fma_rsh_e2 < 0);

  reg signed [FMA_EXP_W-1:0] fma_fexp_e2;
  reg [FMA_RSH_W-1:0] fma_rsh_sel_e2;

  always @(*) begin
    if (fma_pzero_e2) begin
      fma_fexp_e2 = fma_cexp_e2 - FMA_ZERO_LSB_S;
      fma_rsh_sel_e2 = FMA_TOP_LSB_S[FMA_RSH_W-1:0] - FMA_ZERO_LSB_S[FMA_RSH_W-1:0];
    end else if (fma_dom_e2) begin
      fma_fexp_e2 = fma_cexp_e2 - FMA_TOP_LSB_S;
      fma_rsh_sel_e2 = {FMA_RSH_W{1'b0}};
    end else if (fma_rsh_e2 > FMA_RSH_MAX_S) begin
      fma_fexp_e2 = fma_pexp_e2;
      fma_rsh_sel_e2 = FMA_RSH_MAX_S[FMA_RSH_W-1:0];
    end else begin
      fma_fexp_e2 = fma_pexp_e2;
      fma_rsh_sel_e2 = fma_rsh_e2[FMA_RSH_W-1:0];
    end
  end

  wire [RDQ_BSIG_W-1:0] fma_csig_e2 = fma_zero2_e2 ? {RDQ_BSIG_W{1'b0}} : fma_nsig2_e2;

  // ---------------------------------------------------------------------------
  // Addend state, held through the iterations
  // ---------------------------------------------------------------------------
  reg [RDQ_BSIG_W-1:0] fma_hold_csig;
  reg [FMA_RSH_W-1:0] fma_hold_rsh;
  reg signed [FMA_EXP_W-1:0] fma_hold_fexp;
  reg fma_hold_pzero;
  reg fma_hold_dom;
  reg fma_hold_sub;
  reg fma_hold_sign_p;
  reg fma_hold_sign_c;
  reg fma_hold_rdn;
  reg fma_hold_spec;
  reg [FMA_CLS_W-1:0] fma_hold_spec_class;
  reg fma_hold_spec_sign;
  reg fma_hold_invalid;

  always @(posedge clk) begin
    if (fma_start_e2) begin
      fma_hold_csig       <= fma_csig_e2;
      fma_hold_rsh        <= fma_rsh_sel_e2;
      fma_hold_fexp       <= fma_fexp_e2;
      fma_hold_pzero      <= fma_pzero_e2;
      fma_hold_dom        <= fma_dom_e2;
      fma_hold_sub        <= fma_sub_e2;
      fma_hold_sign_p     <= fma_sign_p_e2;
      fma_hold_sign_c     <= fma_sign2_e2;
      fma_hold_rdn        <= fma_rm_e2 == RDQ_RM_RDN;
      fma_hold_spec       <= fma_spec_e2;
      fma_hold_spec_class <= fma_spec_class_e2;
      fma_hold_spec_sign  <= fma_spec_sign_e2;
      fma_hold_invalid    <= fma_invalid_e2;
    end
  end

  // ===========================================================================
  // Fold stage valids
  // ===========================================================================
  reg fma_f1_valid;
  reg fma_f2_valid;
  reg fma_f3_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fma_f1_valid <= 1'b0;
      fma_f2_valid <= 1'b0;
      fma_f3_valid <= 1'b0;
    end else begin
      fma_f1_valid <= fma_load & ~iss_flush;
      fma_f2_valid <= fma_f1_valid & ~iss_flush;
      fma_f3_valid <= fma_f2_valid & ~iss_flush;
    end
  end

  assign fma_done = fma_f3_valid;

  // ===========================================================================
  // F1: low half and leading-digit indicator
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Product placement
  // ---------------------------------------------------------------------------
  // An addend far above the product leaves the product as a stand-in unit
  // at field bit 1, below every round position the window can take.
  reg [FMA_SUM_W-1:0] fma_pfield_load;

  always @(*) begin
    if (fma_hold_pzero) begin
      fma_pfield_load = {FMA_SUM_W{1'b0}};
    end else if (fma_hold_dom) begin
      fma_pfield_load = {{(FMA_SUM_W - 2) {1'b0}}, 2'b10};
    end else begin
      fma_pfield_load = {{FMA_TOP_PAD{1'b0}}, fma_product, 1'b0};
    end
  end

  // ---------------------------------------------------------------------------
  // Addend shift
  // ---------------------------------------------------------------------------
  // The shift runs from the held amount in the last iteration, because
  // the exponent adds before it fill the E2 cycle.
  wire [FMA_SHV_W-1:0] fma_cshift = {fma_hold_csig, {FMA_SUM_W{1'b0}}} >> fma_hold_rsh;
  wire [FMA_SUM_W-1:0] fma_cfield_load = {
    fma_cshift[FMA_SHV_W-1-:FMA_FIELD_W], |fma_cshift[FMA_SHV_W-FMA_FIELD_W-1:0]
  };

  reg [FMA_SUM_W-1:0] fma_f1_pfield;
  reg [FMA_SUM_W-1:0] fma_f1_cfield;
  reg signed [FMA_EXP_W-1:0] fma_f1_fexp;
  reg fma_f1_sub;
  reg fma_f1_sign_p;
  reg fma_f1_sign_c;
  reg fma_f1_rdn;
  reg fma_f1_spec;
  reg [FMA_CLS_W-1:0] fma_f1_spec_class;
  reg fma_f1_spec_sign;
  reg fma_f1_invalid;

  always @(posedge clk) begin
    if (fma_load) begin
      fma_f1_pfield     <= fma_pfield_load;
      fma_f1_cfield     <= fma_cfield_load;
      fma_f1_fexp       <= fma_hold_fexp;
      fma_f1_sub        <= fma_hold_sub;
      fma_f1_sign_p     <= fma_hold_sign_p;
      fma_f1_sign_c     <= fma_hold_sign_c;
      fma_f1_rdn        <= fma_hold_rdn;
      fma_f1_spec       <= fma_hold_spec;
      fma_f1_spec_class <= fma_hold_spec_class;
      fma_f1_spec_sign  <= fma_hold_spec_sign;
      fma_f1_invalid    <= fma_hold_invalid;
    end
  end

  // ---------------------------------------------------------------------------
  // Operands
  // ---------------------------------------------------------------------------
  // Product bit 0 is always clear, so P - A = (P | 1) + ~A without a
  // carry-in, and A - P = ~(P + ~A).
  wire [FMA_ADD_W-1:0] fma_f1_op_p = {1'b0, fma_f1_pfield};
  wire [FMA_ADD_W-1:0] fma_f1_op_c = {1'b0, fma_f1_cfield} ^ {FMA_ADD_W{fma_f1_sub}};
  wire [FMA_ADD_W-1:0] fma_f1_op_p1 = fma_f1_op_p | {{(FMA_ADD_W - 1) {1'b0}}, fma_f1_sub};

  // A zero sum is known from the fields themselves: equal fields for a
  // subtraction, two zero fields for an addition. Taking it here keeps the
  // zero test of the magnitude off the F2 sign path.
  wire fma_f1_zero = fma_f1_sub ? (fma_f1_pfield == fma_f1_cfield) :
      ~|(fma_f1_pfield | fma_f1_cfield);

  // The indicator runs one bit above the sign, because a sum whose top
  // bits are a run of propagates is marked at the sign position.
  wire [FMA_ADD_W-1:0] fma_f1_mark;

  rdq_bmul_lza #(
      .LZA_W(FMA_ADD_W + 1)
  ) u_lza (
      .lza_a   ({1'b0, fma_f1_op_p1}),
      .lza_b   ({fma_f1_sub, fma_f1_op_c}),
      .lza_mark(fma_f1_mark)
  );

  // ---------------------------------------------------------------------------
  // Low half, both carry-ins
  // ---------------------------------------------------------------------------
  wire [FMA_LOW_W:0] fma_f1_low0 = {1'b0, fma_f1_op_p[FMA_LOW_W-1:0]} + {1'b0, fma_f1_op_c[FMA_LOW_W-1:0]};
  wire [FMA_LOW_W:0] fma_f1_low1 = {1'b0, fma_f1_op_p[FMA_LOW_W-1:0]} +
      {1'b0, fma_f1_op_c[FMA_LOW_W-1:0]} + {{FMA_LOW_W{1'b0}}, 1'b1};

  reg [FMA_LOW_W-1:0] fma_f2_low0;
  reg [FMA_LOW_W-1:0] fma_f2_low1;
  reg fma_f2_carry0;
  reg fma_f2_carry1;
  reg [FMA_HIGH_W-1:0] fma_f2_high_p;
  reg [FMA_HIGH_W-1:0] fma_f2_high_c;
  reg [FMA_ADD_W-1:0] fma_f2_mark;
  reg signed [FMA_EXP_W-1:0] fma_f2_fexp;
  reg fma_f2_sub;
  reg fma_f2_sign_p;
  reg fma_f2_sign_c;
  reg fma_f2_rdn;
  reg fma_f2_spec;
  reg [FMA_CLS_W-1:0] fma_f2_spec_class;
  reg fma_f2_spec_sign;
  reg fma_f2_invalid;
  reg fma_f2_zero;

  always @(posedge clk) begin
    if (fma_f1_valid) begin
      fma_f2_low0       <= fma_f1_low0[FMA_LOW_W-1:0];
      fma_f2_low1       <= fma_f1_low1[FMA_LOW_W-1:0];
      fma_f2_carry0     <= fma_f1_low0[FMA_LOW_W];
      fma_f2_carry1     <= fma_f1_low1[FMA_LOW_W];
      fma_f2_high_p     <= fma_f1_op_p[FMA_ADD_W-1:FMA_LOW_W];
      fma_f2_high_c     <= fma_f1_op_c[FMA_ADD_W-1:FMA_LOW_W];
      fma_f2_mark       <= fma_f1_mark;
      fma_f2_fexp       <= fma_f1_fexp;
      fma_f2_sub        <= fma_f1_sub;
      fma_f2_sign_p     <= fma_f1_sign_p;
      fma_f2_sign_c     <= fma_f1_sign_c;
      fma_f2_rdn        <= fma_f1_rdn;
      fma_f2_spec       <= fma_f1_spec;
      fma_f2_spec_class <= fma_f1_spec_class;
      fma_f2_spec_sign  <= fma_f1_spec_sign;
      fma_f2_invalid    <= fma_f1_invalid;
      fma_f2_zero       <= fma_f1_zero;
    end
  end

  // ===========================================================================
  // F2: high half, magnitude and window position
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // High half and magnitude
  // ---------------------------------------------------------------------------
  wire [FMA_HIGH_W-1:0] fma_f2_high0 = fma_f2_high_p + fma_f2_high_c;
  wire [FMA_HIGH_W-1:0] fma_f2_high1 = fma_f2_high_p + fma_f2_high_c + {{(FMA_HIGH_W - 1) {1'b0}}, 1'b1};
  wire [FMA_SUM_W-1:0] fma_f2_sum0 = {
    fma_f2_carry0 ? fma_f2_high1[FMA_HIGH_W-2:0] : fma_f2_high0[FMA_HIGH_W-2:0], fma_f2_low0
  };
  wire [FMA_ADD_W-1:0] fma_f2_sum1 = {fma_f2_carry1 ? fma_f2_high1 : fma_f2_high0, fma_f2_low1};
  wire fma_f2_neg = fma_f2_sub & fma_f2_sum1[FMA_ADD_W-1];

  reg [FMA_SUM_W-1:0] fma_f2_mag;

  always @(*) begin
    if (!fma_f2_sub) begin
      fma_f2_mag = fma_f2_sum0;
    end else if (fma_f2_neg) begin
      fma_f2_mag = ~fma_f2_sum0;
    end else begin
      fma_f2_mag = fma_f2_sum1[FMA_SUM_W-1:0];
    end
  end

  wire fma_f2_sign = fma_f2_zero ? (fma_f2_sub ? fma_f2_rdn : fma_f2_sign_p) : (fma_f2_neg ? fma_f2_sign_c : fma_f2_sign_p);

  // ---------------------------------------------------------------------------
  // Window position
  // ---------------------------------------------------------------------------
  // The anticipated leading digit goes to window position 142. The true
  // one lies at 141, 142 or 143, and F3 corrects 141.
  wire [FMA_LZC_W-1:0] fma_f2_lead_zeros;
  wire fma_f2_mark_zero;

  rdq_lzc #(
      .WIDTH  (FMA_ADD_W),
      .COUNT_W(FMA_LZC_W)
  ) u_lzc (
      .data (fma_f2_mark),
      .count(fma_f2_lead_zeros),
      .zero (fma_f2_mark_zero)
  );

  wire signed [FMA_EXP_W-1:0] fma_f2_lead = FMA_SUM_W[FMA_EXP_W-1:0] -
      {{(FMA_EXP_W - FMA_LZC_W) {1'b0}}, fma_f2_lead_zeros};
  wire signed [FMA_EXP_W-1:0] fma_f2_shift_norm = fma_f2_lead - FMA_LEAD_S;
  wire signed [FMA_EXP_W-1:0] fma_f2_exp_norm = fma_f2_fexp + fma_f2_shift_norm;
  // An empty indicator leaves the window at the lowest exponent
  wire fma_f2_limited = fma_f2_mark_zero | (fma_f2_exp_norm < FMA_EMIN);
  wire signed [FMA_EXP_W-1:0] fma_f2_shift = fma_f2_limited ? FMA_EMIN - fma_f2_fexp : fma_f2_shift_norm;
  wire signed [FMA_EXP_W-1:0] fma_f2_ush_full = fma_f2_shift + FMA_USH_OFF;
  wire [FMA_USH_W-1:0] fma_f2_ush = (fma_f2_ush_full > FMA_USH_MAX_S) ? FMA_USH_MAX_S[FMA_USH_W-1:0] :
      fma_f2_ush_full[FMA_USH_W-1:0];

  reg [FMA_SUM_W-1:0] fma_f3_mag;
  reg [FMA_USH_W-1:0] fma_f3_ush;
  reg signed [FMA_EXP_W-1:0] fma_f3_wexp;
  reg fma_f3_zero;
  reg fma_f3_sign;
  reg fma_f3_spec;
  reg [FMA_CLS_W-1:0] fma_f3_spec_class;
  reg fma_f3_spec_sign;
  reg fma_f3_invalid;

  always @(posedge clk) begin
    if (fma_f2_valid) begin
      fma_f3_mag        <= fma_f2_mag;
      fma_f3_ush        <= fma_f2_ush;
      fma_f3_wexp       <= fma_f2_limited ? FMA_EMIN : fma_f2_exp_norm;
      fma_f3_zero       <= fma_f2_zero;
      fma_f3_sign       <= fma_f2_sign;
      fma_f3_spec       <= fma_f2_spec;
      fma_f3_spec_class <= fma_f2_spec_class;
      fma_f3_spec_sign  <= fma_f2_spec_sign;
      fma_f3_invalid    <= fma_f2_invalid;
    end
  end

  // ===========================================================================
  // F3: window, sticky and correction
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Window shift
  // ---------------------------------------------------------------------------
  // Only the window and the bit below it are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FMA_WSH_W-1:0] fma_f3_wide = {fma_f3_mag, {RDQ_WIN_W{1'b0}}} >> fma_f3_ush;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RDQ_WIN_W-1:0] fma_f3_win_raw = fma_f3_wide[RDQ_WIN_W:1];
  wire fma_f3_below = fma_f3_wide[0];

  // ---------------------------------------------------------------------------
  // Sticky below the window and below the corrected window
  // ---------------------------------------------------------------------------
  // Field bit j lies below window position 0 when j + 143 < u.
  reg [FMA_SUM_W-1:0] fma_f3_mask;
  reg [FMA_SUM_W-1:0] fma_f3_mask_low;
  integer bit_index;

  always @(*) begin
    for (bit_index = 0; bit_index < FMA_SUM_W; bit_index = bit_index + 1) begin
      fma_f3_mask[bit_index] = bit_index + FMA_LEAD_POS + 1 < fma_f3_ush;
      fma_f3_mask_low[bit_index] = bit_index + FMA_LEAD_POS + 2 < fma_f3_ush;
    end
  end

  wire fma_f3_sticky_raw = |(fma_f3_mag & fma_f3_mask);
  wire fma_f3_sticky_low = |(fma_f3_mag & fma_f3_mask_low);

  // ---------------------------------------------------------------------------
  // One-position correction and range
  // ---------------------------------------------------------------------------
  wire fma_f3_fix = ~|fma_f3_win_raw[RDQ_WIN_W-1:RDQ_WIN_W-2] & (fma_f3_wexp > FMA_EMIN);
  wire signed [FMA_EXP_W-1:0] fma_f3_exp_fix = fma_f3_fix ? fma_f3_wexp - FMA_ONE_S : fma_f3_wexp;
  wire fma_f3_huge = fma_f3_exp_fix > FMA_HUGE;

  always @(*) begin
    if (fma_f3_spec | fma_f3_zero) begin
      fma_win    = {RDQ_WIN_W{1'b0}};
      fma_sticky = 1'b0;
      fma_exp    = {RDQ_EXP_W{1'b0}};
    end else if (fma_f3_huge) begin
      fma_win    = {1'b1, {(RDQ_WIN_W - 1) {1'b0}}};
      fma_sticky = 1'b1;
      fma_exp    = FMA_HUGE[RDQ_EXP_W-1:0];
    end else if (fma_f3_fix) begin
      fma_win    = {fma_f3_win_raw[RDQ_WIN_W-2:0], fma_f3_below};
      fma_sticky = fma_f3_sticky_low;
      fma_exp    = fma_f3_exp_fix[RDQ_EXP_W-1:0];
    end else begin
      fma_win    = fma_f3_win_raw;
      fma_sticky = fma_f3_sticky_raw;
      fma_exp    = fma_f3_exp_fix[RDQ_EXP_W-1:0];
    end
  end

  // ===========================================================================
  // Residue check of the fold
  // ===========================================================================
  rdq_bmul_fres u_fres (
      .clk           (clk),
      .rst_n         (rst_n),
      .iss_flush     (iss_flush),
      .fres_load     (fma_load),
      .fres_pzero    (fma_hold_pzero),
      .fres_dom      (fma_hold_dom),
      .fres_prod_r   (fma_prod_r),
      .fres_f1_valid (fma_f1_valid),
      .fres_f1_cfield(fma_f1_cfield),
      .fres_f1_sub   (fma_f1_sub),
      .fres_f1_carry0(fma_f1_low0[FMA_LOW_W]),
      .fres_f1_carry1(fma_f1_low1[FMA_LOW_W]),
      .fres_f2_valid (fma_f2_valid),
      .fres_f2_carry0(fma_f2_carry0),
      .fres_f2_carry1(fma_f2_carry1),
      .fres_f2_neg   (fma_f2_neg),
      .fres_f3_valid (fma_f3_valid),
      .fres_f3_mag   (fma_f3_mag),
      .fres_fail_e6  (fma_chk_e6)
  );

  assign fma_sign = fma_f3_sign;
  assign fma_spec = fma_f3_spec;
  assign fma_spec_class = fma_f3_spec_class;
  assign fma_spec_sign = fma_f3_spec_sign;
  assign fma_spec_flags = {fma_f3_invalid, {(RDQ_FLAG_W - 1) {1'b0}}};

endmodule
