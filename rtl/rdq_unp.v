// ============================================================================
// rdq_unp.v : E1 operand unpack, classify and normalize
// ============================================================================

module rdq_unp (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  2:0] format_e1,
    input  wire [127:0] data_e1,
    output reg          sign_e2,
    output reg  [  2:0] class_e2,
    output reg  [135:0] coef_e2,
    output reg  [ 15:0] exp_e2,
    output reg  [  7:0] lzc_e2,
    output reg  [112:0] nsig_e2,
    output reg  [ 15:0] nexp_e2
);

  `include "rdq_defs.vh"

  // --------------------------------------------------------------------------
  // Field sizes
  // --------------------------------------------------------------------------
  localparam integer DECLETS = 11;
  localparam integer TRAIL_DIG = 3 * DECLETS;
  localparam integer DLZC_W = 6;
  localparam integer DEXP_W = 14;
  localparam integer CONT_W = 12;
  localparam integer D64_CONT_W = 8;
  localparam integer D32_CONT_W = 6;
  localparam integer D128_TOP_HI = 126;
  localparam integer D64_TOP_HI = 62;
  localparam integer D32_TOP_HI = 30;
  localparam integer DFMTS = 3;
  localparam integer BLZC_W = 7;
  localparam integer BEXP_W = 15;
  localparam integer B64_EXP_W = 11;
  localparam integer B64_SIG_W = 53;
  localparam integer B64_PAD_W = RDQ_BSIG_W - B64_SIG_W;
  localparam integer D64_PAD_W = 4 * (RDQ_DIG34 - RDQ_DIG16);
  localparam integer D32_PAD_W = 4 * (RDQ_DIG34 - RDQ_DIG7);

  // --------------------------------------------------------------------------
  // Format decode
  // --------------------------------------------------------------------------
  // Reserved format codes unpack as decimal128. Issue never sends them to a
  // pipeline operation, and a fixed choice keeps X out of the flops.
  wire unp_d32_e1 = (format_e1 == RDQ_FMT_D32);
  wire unp_d64_e1 = (format_e1 == RDQ_FMT_D64);
  wire unp_b64_e1 = (format_e1 == RDQ_FMT_B64);
  wire unp_dec_e1 = ~unp_b64_e1 & (format_e1 != RDQ_FMT_B128);

  reg  unp_sign_e1;

  always @(*) begin
    if (unp_d32_e1) unp_sign_e1 = data_e1[31];
    else if (unp_d64_e1 | unp_b64_e1) unp_sign_e1 = data_e1[63];
    else unp_sign_e1 = data_e1[127];
  end

  // ==========================================================================
  // Decimal
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Trailing declets
  // --------------------------------------------------------------------------
  // Every format keeps declet k in bits 10k+9:10k, so one row of decoders
  // serves all three and the unused digits are dropped below.
  wire [4*TRAIL_DIG-1:0] unp_trail_e1;
  wire [  TRAIL_DIG-1:0] unp_trail_nz_e1;

  genvar declet;
  generate
    for (declet = 0; declet < DECLETS; declet = declet + 1) begin : g_declet
      rdq_dpd_dec u_dpd_dec (
          .declet(data_e1[10*declet+:10]),
          .digits(unp_trail_e1[12*declet+:12])
      );
    end
  endgenerate

  genvar digit;
  generate
    for (digit = 0; digit < TRAIL_DIG; digit = digit + 1) begin : g_trail_nz
      assign unp_trail_nz_e1[digit] = |unp_trail_e1[4*digit+:4];
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Decode per format
  // --------------------------------------------------------------------------
  // Each decimal format is decoded in full from its own fixed bits, and the
  // format picks one result only at the flops. This keeps the format decode
  // and its fan-out off the digit count and the class.
  wire [DFMTS*DEXP_W-1:0] unp_fmt_exp_e1;
  wire [     4*DFMTS-1:0] unp_fmt_msd_e1;
  wire [       DFMTS-1:0] unp_fmt_spec_e1;
  wire [       DFMTS-1:0] unp_fmt_inf_e1;
  wire [DFMTS*DLZC_W-1:0] unp_fmt_lzc_e1;
  wire [     3*DFMTS-1:0] unp_fmt_class_e1;

  genvar dfmt;
  generate
    for (dfmt = 0; dfmt < DFMTS; dfmt = dfmt + 1) begin : g_dfmt
      localparam integer DIGITS = (dfmt == 0) ? RDQ_DIG7 : (dfmt == 1) ? RDQ_DIG16 : RDQ_DIG34;
      localparam integer CONT = (dfmt == 0) ? D32_CONT_W : (dfmt == 1) ? D64_CONT_W : CONT_W;
      localparam integer TOP_HI = (dfmt == 0) ? D32_TOP_HI : (dfmt == 1) ? D64_TOP_HI : D128_TOP_HI;
      localparam integer EXP_W = CONT + 2;

      // Combination field
      wire [4:0] comb_top_e1 = data_e1[TOP_HI-:5];
      wire [CONT-1:0] comb_cont_e1 = data_e1[TOP_HI-5-:CONT];
      wire spec_e1 = &comb_top_e1[4:1];
      wire inf_e1 = spec_e1 & ~comb_top_e1[0];
      wire nan_e1 = spec_e1 & comb_top_e1[0];
      wire large_e1 = &comb_top_e1[4:3] & ~spec_e1;
      wire [EXP_W-1:0] exp_e1 = {large_e1 ? comb_top_e1[2:1] : comb_top_e1[4:3], comb_cont_e1};

      // A NaN payload comes from the trailing field alone, so its leading
      // digit is forced to zero here.
      wire [       3:0] msd_e1 = spec_e1 ? 4'd0 :
                                 large_e1 ? {3'b100, comb_top_e1[0]} :
                                 {1'b0, comb_top_e1[2:0]};
      wire msd_nz_e1 = ~spec_e1 & (large_e1 | (|comb_top_e1[2:0]));

      // Leading zero digits
      wire [DIGITS-1:0] nonzero_e1 = {msd_nz_e1, unp_trail_nz_e1[DIGITS-2:0]};
      wire [DLZC_W-1:0] count_e1;
      wire zero_e1;

      rdq_lzc #(
          .WIDTH  (DIGITS),
          .COUNT_W(DLZC_W)
      ) u_dlzc (
          .data (nonzero_e1),
          .count(count_e1),
          .zero (zero_e1)
      );

      // Subnormal test
      // With bias = emax + P - 2, a nonzero coefficient is subnormal when its
      // biased exponent is below its leading zero count, which is when no
      // nonzero digit d has exp >= P - 1 - d. The digit flags are masked by
      // these exponent tests, so no compare waits for the count.
      wire [DIGITS-1:0] high_e1;

      for (digit = 0; digit < DIGITS - 1; digit = digit + 1) begin : g_mask
        localparam integer LIMIT = DIGITS - 1 - digit;
        assign high_e1[digit] = nonzero_e1[digit] & (exp_e1 >= LIMIT[EXP_W-1:0]);
      end

      assign high_e1[DIGITS-1] = msd_nz_e1;

      wire sub_e1 = ~|high_e1;

      // Class
      reg [2:0] class_e1;

      always @(*) begin
        if (nan_e1) class_e1 = comb_cont_e1[CONT-1] ? RDQ_CL_SNAN : RDQ_CL_QNAN;
        else if (inf_e1) class_e1 = RDQ_CL_INF;
        else if (zero_e1) class_e1 = RDQ_CL_ZERO;
        else if (sub_e1) class_e1 = RDQ_CL_SUB;
        else class_e1 = RDQ_CL_NORM;
      end

      assign unp_fmt_exp_e1[dfmt*DEXP_W+:DEXP_W] = {{(DEXP_W - EXP_W) {1'b0}}, exp_e1};
      assign unp_fmt_msd_e1[4*dfmt+:4]           = msd_e1;
      assign unp_fmt_spec_e1[dfmt]               = spec_e1;
      assign unp_fmt_inf_e1[dfmt]                = inf_e1;
      assign unp_fmt_lzc_e1[dfmt*DLZC_W+:DLZC_W] = inf_e1 ? DIGITS[DLZC_W-1:0] : count_e1;
      assign unp_fmt_class_e1[3*dfmt+:3]         = class_e1;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Format select
  // --------------------------------------------------------------------------
  localparam integer SEL_D32 = 0;
  localparam integer SEL_D64 = 1;
  localparam integer SEL_D128 = 2;

  reg [DEXP_W-1:0] unp_dexp_e1;
  reg [       3:0] unp_dmsd_e1;
  reg              unp_dspec_e1;
  reg              unp_dinf_e1;
  reg [DLZC_W-1:0] unp_dlzc_e1;
  reg [       2:0] unp_dclass_e1;

  always @(*) begin
    if (unp_d32_e1) begin
      unp_dexp_e1   = unp_fmt_exp_e1[SEL_D32*DEXP_W+:DEXP_W];
      unp_dmsd_e1   = unp_fmt_msd_e1[4*SEL_D32+:4];
      unp_dspec_e1  = unp_fmt_spec_e1[SEL_D32];
      unp_dinf_e1   = unp_fmt_inf_e1[SEL_D32];
      unp_dlzc_e1   = unp_fmt_lzc_e1[SEL_D32*DLZC_W+:DLZC_W];
      unp_dclass_e1 = unp_fmt_class_e1[3*SEL_D32+:3];
    end else if (unp_d64_e1) begin
      unp_dexp_e1   = unp_fmt_exp_e1[SEL_D64*DEXP_W+:DEXP_W];
      unp_dmsd_e1   = unp_fmt_msd_e1[4*SEL_D64+:4];
      unp_dspec_e1  = unp_fmt_spec_e1[SEL_D64];
      unp_dinf_e1   = unp_fmt_inf_e1[SEL_D64];
      unp_dlzc_e1   = unp_fmt_lzc_e1[SEL_D64*DLZC_W+:DLZC_W];
      unp_dclass_e1 = unp_fmt_class_e1[3*SEL_D64+:3];
    end else begin
      unp_dexp_e1   = unp_fmt_exp_e1[SEL_D128*DEXP_W+:DEXP_W];
      unp_dmsd_e1   = unp_fmt_msd_e1[4*SEL_D128+:4];
      unp_dspec_e1  = unp_fmt_spec_e1[SEL_D128];
      unp_dinf_e1   = unp_fmt_inf_e1[SEL_D128];
      unp_dlzc_e1   = unp_fmt_lzc_e1[SEL_D128*DLZC_W+:DLZC_W];
      unp_dclass_e1 = unp_fmt_class_e1[3*SEL_D128+:3];
    end
  end

  // --------------------------------------------------------------------------
  // Coefficient
  // --------------------------------------------------------------------------
  // DPD digits never exceed 9, so a large-form coefficient is at most
  // 10^P - 1 and no coefficient or payload can be out of range here.
  reg [RDQ_COEF_W-1:0] unp_dcoef_e1;

  always @(*) begin
    if (unp_dinf_e1) unp_dcoef_e1 = {RDQ_COEF_W{1'b0}};
    else if (unp_d32_e1)
      unp_dcoef_e1 = {{D32_PAD_W{1'b0}}, unp_dmsd_e1, unp_trail_e1[4*(RDQ_DIG7-1)-1:0]};
    else if (unp_d64_e1)
      unp_dcoef_e1 = {{D64_PAD_W{1'b0}}, unp_dmsd_e1, unp_trail_e1[4*(RDQ_DIG16-1)-1:0]};
    else unp_dcoef_e1 = {unp_dmsd_e1, unp_trail_e1};
  end

  wire [RDQ_EXP_W-1:0] unp_dexp_out_e1 = unp_dspec_e1 ? {RDQ_EXP_W{1'b0}} :
                                         {{(RDQ_EXP_W - DEXP_W) {1'b0}}, unp_dexp_e1};

  // ==========================================================================
  // Binary
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Field split
  // --------------------------------------------------------------------------
  // Each binary format is split from its own fixed bits, and the format
  // picks between the two only where a result is formed.
  wire unp_b128_exp_zero_e1 = ~|data_e1[126:112];
  wire unp_b128_exp_max_e1 = &data_e1[126:112];
  wire unp_b128_hidden_e1 = ~unp_b128_exp_zero_e1 & ~unp_b128_exp_max_e1;
  wire [RDQ_BSIG_W-1:0] unp_b128_sig_e1 = {unp_b128_hidden_e1, data_e1[111:0]};

  wire unp_b64_exp_zero_e1 = ~|data_e1[62:52];
  wire unp_b64_exp_max_e1 = &data_e1[62:52];
  wire unp_b64_hidden_e1 = ~unp_b64_exp_zero_e1 & ~unp_b64_exp_max_e1;
  wire [B64_SIG_W-1:0] unp_b64_sig_e1 = {unp_b64_hidden_e1, data_e1[51:0]};

  wire unp_bexp_zero_e1 = unp_b64_e1 ? unp_b64_exp_zero_e1 : unp_b128_exp_zero_e1;
  wire unp_bexp_max_e1 = unp_b64_e1 ? unp_b64_exp_max_e1 : unp_b128_exp_max_e1;
  wire unp_frac_zero_e1 = unp_b64_e1 ? ~|data_e1[51:0] : ~|data_e1[111:0];
  wire unp_quiet_e1 = unp_b64_e1 ? data_e1[51] : data_e1[111];

  // Significand in place
  wire [RDQ_BSIG_W-1:0] unp_bsig_e1 = unp_b64_e1 ? {{B64_PAD_W{1'b0}}, unp_b64_sig_e1} :
                                      unp_b128_sig_e1;

  // --------------------------------------------------------------------------
  // Binary class and exponent
  // --------------------------------------------------------------------------
  reg [2:0] unp_bclass_e1;

  always @(*) begin
    if (unp_bexp_max_e1) begin
      if (unp_frac_zero_e1) unp_bclass_e1 = RDQ_CL_INF;
      else unp_bclass_e1 = unp_quiet_e1 ? RDQ_CL_QNAN : RDQ_CL_SNAN;
    end else if (unp_bexp_zero_e1) begin
      unp_bclass_e1 = unp_frac_zero_e1 ? RDQ_CL_ZERO : RDQ_CL_SUB;
    end else begin
      unp_bclass_e1 = RDQ_CL_NORM;
    end
  end

  // Subnormals and zero report exponent 1, so the significand weight is the
  // same as for the smallest normal.
  wire [RDQ_EXP_W-1:0] unp_b128_exp_out_e1 = unp_b128_exp_max_e1 ? {RDQ_EXP_W{1'b0}} :
                                             unp_b128_exp_zero_e1 ? {{(RDQ_EXP_W - 1) {1'b0}}, 1'b1} :
                                             {{(RDQ_EXP_W - BEXP_W) {1'b0}}, data_e1[126:112]};
  wire [RDQ_EXP_W-1:0] unp_b64_exp_out_e1 = unp_b64_exp_max_e1 ? {RDQ_EXP_W{1'b0}} :
                                            unp_b64_exp_zero_e1 ? {{(RDQ_EXP_W - 1) {1'b0}}, 1'b1} :
                                            {{(RDQ_EXP_W - B64_EXP_W) {1'b0}}, data_e1[62:52]};
  wire [RDQ_EXP_W-1:0] unp_bexp_out_e1 = unp_b64_e1 ? unp_b64_exp_out_e1 : unp_b128_exp_out_e1;

  // --------------------------------------------------------------------------
  // Leading zeros and normalize
  // --------------------------------------------------------------------------
  // Long path of E1: counter tree, then the shifter and the exponent
  // subtract. Each format is counted and normalized on its own, and the
  // format picks one result only at the flops. This keeps the format decode
  // and its fan-out off the counter. A zero significand counts its full
  // width, which gives binary64 its 53.
  wire [BLZC_W-1:0] unp_b128_lzc_e1;
  wire [BLZC_W-1:0] unp_b64_lzc_e1;

  /* verilator lint_off PINCONNECTEMPTY */
  rdq_lzc #(
      .WIDTH  (RDQ_BSIG_W),
      .COUNT_W(BLZC_W)
  ) u_lzc (
      .data (unp_b128_sig_e1),
      .count(unp_b128_lzc_e1),
      .zero ()
  );

  rdq_lzc #(
      .WIDTH  (B64_SIG_W),
      .COUNT_W(BLZC_W)
  ) u_lzc64 (
      .data (unp_b64_sig_e1),
      .count(unp_b64_lzc_e1),
      .zero ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [RDQ_BSIG_W-1:0] unp_b128_norm_e1 = unp_b128_sig_e1 << unp_b128_lzc_e1;
  wire [B64_SIG_W-1:0] unp_b64_norm_e1 = unp_b64_sig_e1 << unp_b64_lzc_e1;
  wire [RDQ_EXP_W-1:0] unp_b128_nexp_e1 = unp_b128_exp_out_e1 -
      {{(RDQ_EXP_W - BLZC_W) {1'b0}}, unp_b128_lzc_e1};
  wire [RDQ_EXP_W-1:0] unp_b64_nexp_e1 = unp_b64_exp_out_e1 -
      {{(RDQ_EXP_W - BLZC_W) {1'b0}}, unp_b64_lzc_e1};

  wire [BLZC_W-1:0] unp_blzc_e1 = unp_b64_e1 ? unp_b64_lzc_e1 : unp_b128_lzc_e1;
  wire [RDQ_BSIG_W-1:0] unp_nsig_e1 = unp_b64_e1 ? {{B64_PAD_W{1'b0}}, unp_b64_norm_e1} :
                                      unp_b128_norm_e1;
  wire [RDQ_EXP_W-1:0] unp_nexp_e1 = unp_b64_e1 ? unp_b64_nexp_e1 : unp_b128_nexp_e1;

  // ==========================================================================
  // E2 flops
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sign_e2  <= 1'b0;
      class_e2 <= RDQ_CL_ZERO;
      exp_e2   <= {RDQ_EXP_W{1'b0}};
      lzc_e2   <= {RDQ_LZC_W{1'b0}};
      nexp_e2  <= {RDQ_EXP_W{1'b0}};
    end else begin
      sign_e2 <= unp_sign_e1;
      class_e2 <= unp_dec_e1 ? unp_dclass_e1 : unp_bclass_e1;
      exp_e2 <= unp_dec_e1 ? unp_dexp_out_e1 : unp_bexp_out_e1;
      lzc_e2   <= unp_dec_e1 ? {{(RDQ_LZC_W - DLZC_W) {1'b0}}, unp_dlzc_e1} :
                               {{(RDQ_LZC_W - BLZC_W) {1'b0}}, unp_blzc_e1};
      nexp_e2 <= unp_nexp_e1;
    end
  end

  // Wide datapath flops carry no reset
  always @(posedge clk) begin
    coef_e2 <= unp_dec_e1 ? unp_dcoef_e1 : {{(RDQ_COEF_W - RDQ_BSIG_W) {1'b0}}, unp_bsig_e1};
    nsig_e2 <= unp_nsig_e1;
  end

endmodule
