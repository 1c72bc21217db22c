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
  // Combination field
  // --------------------------------------------------------------------------
  reg [       4:0] unp_comb_top_e1;
  reg [CONT_W-1:0] unp_comb_cont_e1;

  always @(*) begin
    if (unp_d32_e1) begin
      unp_comb_top_e1  = data_e1[30:26];
      unp_comb_cont_e1 = {{(CONT_W - D32_CONT_W) {1'b0}}, data_e1[25:20]};
    end else if (unp_d64_e1) begin
      unp_comb_top_e1  = data_e1[62:58];
      unp_comb_cont_e1 = {{(CONT_W - D64_CONT_W) {1'b0}}, data_e1[57:50]};
    end else begin
      unp_comb_top_e1  = data_e1[126:122];
      unp_comb_cont_e1 = data_e1[121:110];
    end
  end

  wire unp_dspec_e1 = &unp_comb_top_e1[4:1];
  wire unp_dinf_e1 = unp_dspec_e1 & ~unp_comb_top_e1[0];
  wire unp_dnan_e1 = unp_dspec_e1 & unp_comb_top_e1[0];
  wire unp_dlarge_e1 = &unp_comb_top_e1[4:3] & ~unp_dspec_e1;

  // The signaling bit is the top bit of the exponent continuation
  reg  unp_dsignal_e1;

  always @(*) begin
    if (unp_d32_e1) unp_dsignal_e1 = data_e1[25];
    else if (unp_d64_e1) unp_dsignal_e1 = data_e1[57];
    else unp_dsignal_e1 = data_e1[121];
  end

  wire [1:0] unp_dexp_top_e1 = unp_dlarge_e1 ? unp_comb_top_e1[2:1] : unp_comb_top_e1[4:3];

  reg [DEXP_W-1:0] unp_dexp_e1;

  always @(*) begin
    if (unp_d32_e1)
      unp_dexp_e1 = {
        {(DEXP_W - D32_CONT_W - 2) {1'b0}}, unp_dexp_top_e1, unp_comb_cont_e1[D32_CONT_W-1:0]
      };
    else if (unp_d64_e1)
      unp_dexp_e1 = {
        {(DEXP_W - D64_CONT_W - 2) {1'b0}}, unp_dexp_top_e1, unp_comb_cont_e1[D64_CONT_W-1:0]
      };
    else unp_dexp_e1 = {unp_dexp_top_e1, unp_comb_cont_e1};
  end

  // A NaN payload comes from the trailing field alone, so its leading digit
  // is forced to zero here.
  wire [3:0] unp_dmsd_e1 = unp_dspec_e1 ? 4'd0 :
                           unp_dlarge_e1 ? {3'b100, unp_comb_top_e1[0]} :
                           {1'b0, unp_comb_top_e1[2:0]};

  // --------------------------------------------------------------------------
  // Trailing declets
  // --------------------------------------------------------------------------
  // Every format keeps declet k in bits 10k+9:10k, so one row of decoders
  // serves all three and the unused digits are dropped below.
  wire [4*TRAIL_DIG-1:0] unp_trail_e1;

  genvar declet;
  generate
    for (declet = 0; declet < DECLETS; declet = declet + 1) begin : g_declet
      rdq_dpd_dec u_dpd_dec (
          .declet(data_e1[10*declet+:10]),
          .digits(unp_trail_e1[12*declet+:12])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Coefficient
  // --------------------------------------------------------------------------
  // DPD digits never exceed 9, so a large-form coefficient is at most
  // 10^P - 1 and no coefficient or payload can be out of range here.
  reg [RDQ_COEF_W-1:0] unp_dcoef_e1;
  reg [RDQ_COEF_W-1:0] unp_dtop_e1;

  always @(*) begin
    if (unp_dinf_e1) begin
      unp_dcoef_e1 = {RDQ_COEF_W{1'b0}};
      unp_dtop_e1  = {RDQ_COEF_W{1'b0}};
    end else if (unp_d32_e1) begin
      unp_dcoef_e1 = {{D32_PAD_W{1'b0}}, unp_dmsd_e1, unp_trail_e1[4*(RDQ_DIG7-1)-1:0]};
      unp_dtop_e1  = {unp_dmsd_e1, unp_trail_e1[4*(RDQ_DIG7-1)-1:0], {D32_PAD_W{1'b0}}};
    end else if (unp_d64_e1) begin
      unp_dcoef_e1 = {{D64_PAD_W{1'b0}}, unp_dmsd_e1, unp_trail_e1[4*(RDQ_DIG16-1)-1:0]};
      unp_dtop_e1  = {unp_dmsd_e1, unp_trail_e1[4*(RDQ_DIG16-1)-1:0], {D64_PAD_W{1'b0}}};
    end else begin
      unp_dcoef_e1 = {unp_dmsd_e1, unp_trail_e1};
      unp_dtop_e1  = {unp_dmsd_e1, unp_trail_e1};
    end
  end

  // --------------------------------------------------------------------------
  // Leading zero digits
  // --------------------------------------------------------------------------
  wire [DLZC_W-1:0] unp_dlzc_raw_e1;
  wire              unp_dzero_e1;

  rdq_lzc_dig #(
      .DIGITS (RDQ_DIG34),
      .COUNT_W(DLZC_W)
  ) u_lzc_dig (
      .digits(unp_dtop_e1),
      .count (unp_dlzc_raw_e1),
      .zero  (unp_dzero_e1)
  );

  reg [DLZC_W-1:0] unp_dlzc_e1;

  always @(*) begin
    if (!unp_dzero_e1) unp_dlzc_e1 = unp_dlzc_raw_e1;
    else if (unp_d32_e1) unp_dlzc_e1 = RDQ_DIG7[DLZC_W-1:0];
    else if (unp_d64_e1) unp_dlzc_e1 = RDQ_DIG16[DLZC_W-1:0];
    else unp_dlzc_e1 = RDQ_DIG34[DLZC_W-1:0];
  end

  // --------------------------------------------------------------------------
  // Decimal class
  // --------------------------------------------------------------------------
  // With bias = emax + P - 2 in every format, a nonzero coefficient is
  // subnormal exactly when its biased exponent is below its leading zero count.
  wire unp_dsub_e1 = ({{(RDQ_EXP_W - DEXP_W) {1'b0}}, unp_dexp_e1} <
                      {{(RDQ_EXP_W - DLZC_W) {1'b0}}, unp_dlzc_e1});

  reg [2:0] unp_dclass_e1;

  always @(*) begin
    if (unp_dnan_e1) unp_dclass_e1 = unp_dsignal_e1 ? RDQ_CL_SNAN : RDQ_CL_QNAN;
    else if (unp_dinf_e1) unp_dclass_e1 = RDQ_CL_INF;
    else if (unp_dzero_e1) unp_dclass_e1 = RDQ_CL_ZERO;
    else if (unp_dsub_e1) unp_dclass_e1 = RDQ_CL_SUB;
    else unp_dclass_e1 = RDQ_CL_NORM;
  end

  wire [RDQ_EXP_W-1:0] unp_dexp_out_e1 = unp_dspec_e1 ? {RDQ_EXP_W{1'b0}} :
                                         {{(RDQ_EXP_W - DEXP_W) {1'b0}}, unp_dexp_e1};

  // ==========================================================================
  // Binary
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Field split
  // --------------------------------------------------------------------------
  wire [BEXP_W-1:0] unp_bexp_e1 = unp_b64_e1 ? {{(BEXP_W - B64_EXP_W) {1'b0}}, data_e1[62:52]} :
                                  data_e1[126:112];
  wire unp_bexp_zero_e1 = unp_b64_e1 ? ~|data_e1[62:52] : ~|data_e1[126:112];
  wire unp_bexp_max_e1 = unp_b64_e1 ? &data_e1[62:52] : &data_e1[126:112];
  wire unp_frac_zero_e1 = unp_b64_e1 ? ~|data_e1[51:0] : ~|data_e1[111:0];
  wire unp_quiet_e1 = unp_b64_e1 ? data_e1[51] : data_e1[111];
  wire unp_hidden_e1 = ~unp_bexp_zero_e1 & ~unp_bexp_max_e1;

  // Significand in place, and moved to the top of the counter for binary64
  wire [RDQ_BSIG_W-1:0] unp_bsig_e1 = unp_b64_e1 ?
      {{B64_PAD_W{1'b0}}, unp_hidden_e1, data_e1[51:0]} :
      {unp_hidden_e1, data_e1[111:0]};
  wire [RDQ_BSIG_W-1:0] unp_btop_e1 = unp_b64_e1 ?
      {unp_hidden_e1, data_e1[51:0], {B64_PAD_W{1'b0}}} :
      {unp_hidden_e1, data_e1[111:0]};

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
  wire [RDQ_EXP_W-1:0] unp_bexp_out_e1 = unp_bexp_max_e1 ? {RDQ_EXP_W{1'b0}} :
                                         unp_bexp_zero_e1 ? {{(RDQ_EXP_W - 1) {1'b0}}, 1'b1} :
                                         {{(RDQ_EXP_W - BEXP_W) {1'b0}}, unp_bexp_e1};

  // --------------------------------------------------------------------------
  // Leading zeros and normalize
  // --------------------------------------------------------------------------
  // Long path of E1: counter tree, then the 113-bit shifter, then the
  // binary64 placement mux into the flops.
  wire [BLZC_W-1:0] unp_blzc_raw_e1;
  wire unp_bzero_e1;

  rdq_lzc #(
      .WIDTH  (RDQ_BSIG_W),
      .COUNT_W(BLZC_W)
  ) u_lzc (
      .data (unp_btop_e1),
      .count(unp_blzc_raw_e1),
      .zero (unp_bzero_e1)
  );

  wire [BLZC_W-1:0] unp_blzc_e1 = (unp_bzero_e1 & unp_b64_e1) ? B64_SIG_W[BLZC_W-1:0] :
                                  unp_blzc_raw_e1;

  wire [RDQ_BSIG_W-1:0] unp_bnorm_e1 = unp_btop_e1 << unp_blzc_raw_e1;

  wire [RDQ_BSIG_W-1:0] unp_nsig_e1 = unp_b64_e1 ?
      {{B64_PAD_W{1'b0}}, unp_bnorm_e1[RDQ_BSIG_W-1-:B64_SIG_W]} :
      unp_bnorm_e1;

  wire [RDQ_EXP_W-1:0] unp_nexp_e1 = unp_bexp_out_e1 - {{(RDQ_EXP_W - BLZC_W) {1'b0}}, unp_blzc_e1};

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
