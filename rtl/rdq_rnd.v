// ============================================================================
// rdq_rnd.v : rounder and normalizer select, E6 and E7
// ============================================================================
module rdq_rnd (
    clk,
    rst_n,
    iss_format_e6,
    iss_rm_e6,
    iss_format_e7,
    iss_rm_e7,
    add_h0_e6,
    add_h1_e6,
    add_hc_e6,
    add_cout_e6,
    add_cout1_e6,
    add_cin_e6,
    add_mode_e6,
    add_cextra_e6,
    add_sub_e6,
    add_near_e6,
    add_rpos_e6,
    add_lmin_e6,
    add_nsh_e6,
    add_ncnt_e6,
    add_nlim_e6,
    add_sticky_e6,
    add_sign_e6,
    add_exp_e6,
    add_pref_e6,
    add_spec_e6,
    add_spec_class_e6,
    add_spec_sign_e6,
    add_spec_pay_e6,
    add_spec_flags_e6,
    rnd_sign_e8,
    rnd_class_e8,
    rnd_coef_e8,
    rnd_exp_e8,
    rnd_flags_e8
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer RND_POS_W = 8;
  localparam integer RND_IDX_W = 9;
  localparam integer RND_MODE_W = 2;
  localparam integer RND_CLS_W = 3;
  localparam integer RND_CNT_W = 8;
  localparam integer RND_RCLS_W = 2;
  localparam integer RND_DIG_BITS = 4;
  localparam integer RND_SHAMT_W = 8;

  // The window grows by one digit for the carry out of a decimal128 sum,
  // whose top operand digit is the top window digit.
  localparam integer RND_EXT_DIG = RDQ_WIN_DIG + 1;
  localparam integer RND_EXT_W = RDQ_WIN_W + RND_DIG_BITS;

  localparam [RND_MODE_W-1:0] RND_MODE_NEAR = 2'd1;
  localparam [RND_MODE_W-1:0] RND_MODE_AWAY = 2'd2;

  localparam [RND_RCLS_W-1:0] RND_ZERO = 2'd0;
  localparam [RND_RCLS_W-1:0] RND_BELOW = 2'd1;
  localparam [RND_RCLS_W-1:0] RND_HALF = 2'd2;
  localparam [RND_RCLS_W-1:0] RND_ABOVE = 2'd3;

  // Binary frame: significand bits 142 to 30 of a shifted window
  localparam integer RND_BIN_LOW = 30;
  localparam integer RND_BIN_TOP = RND_BIN_LOW + RDQ_BSIG_W - 1;
  localparam integer RND_B128_TOFF_VALUE = RDQ_B128_BIAS + RDQ_BSIG_W - 1;
  localparam [RDQ_EXP_W-1:0] RND_B128_TOFF = RND_B128_TOFF_VALUE[RDQ_EXP_W-1:0];
  localparam integer RND_B128_EMAX_VALUE = RDQ_B128_EMAXB;
  localparam [RDQ_EXP_W-1:0] RND_B128_EMAX = RND_B128_EMAX_VALUE[RDQ_EXP_W-1:0];
  localparam integer RND_B128_INF_VALUE = RDQ_B128_EMAXB + 1;
  localparam [RDQ_EXP_W-1:0] RND_B128_INF = RND_B128_INF_VALUE[RDQ_EXP_W-1:0];

  // Decimal exponent limits as q
  localparam integer RND_D128_QMAX_VALUE = RDQ_D128_QMAX;
  localparam [RDQ_EXP_W-1:0] RND_D128_QMAX = RND_D128_QMAX_VALUE[RDQ_EXP_W-1:0];
  localparam integer RND_D64_QMAX_VALUE = RDQ_D64_QMAX;
  localparam [RDQ_EXP_W-1:0] RND_D64_QMAX = RND_D64_QMAX_VALUE[RDQ_EXP_W-1:0];
  localparam integer RND_D128_QMIN_VALUE = -RDQ_D128_BIAS;
  localparam [RDQ_EXP_W-1:0] RND_D128_QMIN = RND_D128_QMIN_VALUE[RDQ_EXP_W-1:0];
  localparam integer RND_D64_QMIN_VALUE = -RDQ_D64_BIAS;
  localparam [RDQ_EXP_W-1:0] RND_D64_QMIN = RND_D64_QMIN_VALUE[RDQ_EXP_W-1:0];
  localparam integer RND_D128_BIAS_VALUE = RDQ_D128_BIAS;
  localparam [RDQ_EXP_W-1:0] RND_D128_BIAS = RND_D128_BIAS_VALUE[RDQ_EXP_W-1:0];
  localparam integer RND_D64_BIAS_VALUE = RDQ_D64_BIAS;
  localparam [RDQ_EXP_W-1:0] RND_D64_BIAS = RND_D64_BIAS_VALUE[RDQ_EXP_W-1:0];

  // Coefficient span above the round position
  localparam integer RND_SPAN_D128_VALUE = RDQ_DIG34 - 1;
  localparam [RND_IDX_W-1:0] RND_SPAN_D128 = RND_SPAN_D128_VALUE[RND_IDX_W-1:0];
  localparam integer RND_SPAN_D64_VALUE = RDQ_DIG16 - 1;
  localparam [RND_IDX_W-1:0] RND_SPAN_D64 = RND_SPAN_D64_VALUE[RND_IDX_W-1:0];
  localparam integer RND_SPAN_B128_VALUE = RDQ_BSIG_W - 1;
  localparam [RND_IDX_W-1:0] RND_SPAN_B128 = RND_SPAN_B128_VALUE[RND_IDX_W-1:0];

  // Digits of decimal64 above its coefficient in the 34-digit field
  localparam integer RND_D64_GAP_VALUE = RDQ_DIG34 - RDQ_DIG16;
  localparam [RND_CNT_W-1:0] RND_D64_GAP = RND_D64_GAP_VALUE[RND_CNT_W-1:0];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [RDQ_FMT_W-1:0] iss_format_e6;
  input wire [RDQ_RM_W-1:0] iss_rm_e6;
  input wire [RDQ_FMT_W-1:0] iss_format_e7;
  input wire [RDQ_RM_W-1:0] iss_rm_e7;

  input wire [RDQ_WIN_W-1:0] add_h0_e6;
  input wire [RDQ_WIN_W-1:0] add_h1_e6;
  input wire [RDQ_WIN_W-1:0] add_hc_e6;
  input wire add_cout_e6;
  input wire add_cout1_e6;
  input wire add_cin_e6;
  input wire [RND_MODE_W-1:0] add_mode_e6;
  input wire add_cextra_e6;
  input wire add_sub_e6;
  input wire add_near_e6;
  input wire [RND_POS_W-1:0] add_rpos_e6;
  input wire add_lmin_e6;
  input wire [RND_POS_W-1:0] add_nsh_e6;
  input wire [RND_CNT_W-1:0] add_ncnt_e6;
  input wire add_nlim_e6;
  input wire add_sticky_e6;
  input wire add_sign_e6;
  input wire [RDQ_EXP_W-1:0] add_exp_e6;
  input wire [RDQ_EXP_W-1:0] add_pref_e6;
  input wire add_spec_e6;
  input wire [RND_CLS_W-1:0] add_spec_class_e6;
  input wire add_spec_sign_e6;
  input wire [RDQ_COEF_W-1:0] add_spec_pay_e6;
  input wire [RDQ_FLAG_W-1:0] add_spec_flags_e6;

  output reg rnd_sign_e8;
  output reg [RND_CLS_W-1:0] rnd_class_e8;
  output reg [RDQ_COEF_W-1:0] rnd_coef_e8;
  output reg [RDQ_EXP_W-1:0] rnd_exp_e8;
  output reg [RDQ_FLAG_W-1:0] rnd_flags_e8;

  genvar bit_index;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // OR of the four-bit slices of a masked window, so one masked digit comes
  // out as its value and one masked bit as a nonzero slice.
  function [RND_DIG_BITS-1:0] pick;
    input [RND_EXT_W-1:0] masked;
    integer slice;
    begin
      pick = {RND_DIG_BITS{1'b0}};
      for (slice = 0; slice < RND_EXT_DIG; slice = slice + 1) begin
        pick = pick | masked[slice*RND_DIG_BITS+:RND_DIG_BITS];
      end
    end
  endfunction

  function [RND_RCLS_W-1:0] digit_class;
    input [RND_DIG_BITS-1:0] digit;
    begin
      if (digit == 4'd0) digit_class = RND_ZERO;
      else if (digit < 4'd5) digit_class = RND_BELOW;
      else if (digit == 4'd5) digit_class = RND_HALF;
      else digit_class = RND_ABOVE;
    end
  endfunction

  // ===========================================================================
  // E6
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Candidate select
  // ---------------------------------------------------------------------------
  // A subtraction without end-around carry had |X| <= |Y|: HC holds Y - X
  // and the sign flips. Injection is off in those cases.
  wire rnd_dec_e6 = (iss_format_e6 == RDQ_FMT_D64) | (iss_format_e6 == RDQ_FMT_D128);
  wire rnd_d128_e6 = iss_format_e6 == RDQ_FMT_D128;
  wire rnd_swap_e6 = add_sub_e6 & ~add_cout_e6;
  wire [RDQ_WIN_W-1:0] rnd_hw_e6 = rnd_swap_e6 ? add_hc_e6 : (add_cin_e6 ? add_h1_e6 : add_h0_e6);
  wire rnd_hcarry_e6 = ~add_sub_e6 & (add_cin_e6 ? add_cout1_e6 : add_cout_e6);
  wire [RND_EXT_W-1:0] rnd_h_e6 = {{(RND_DIG_BITS - 1) {1'b0}}, rnd_hcarry_e6, rnd_hw_e6};
  wire rnd_sign_e6 = add_sign_e6 ^ rnd_swap_e6;

  wire rnd_mode_near_e6 = add_mode_e6 == RND_MODE_NEAR;
  wire rnd_mode_away_e6 = add_mode_e6 == RND_MODE_AWAY;

  // ---------------------------------------------------------------------------
  // Position masks
  // ---------------------------------------------------------------------------
  wire [RND_IDX_W-1:0] rnd_lpos_e6 = {1'b0, add_rpos_e6};
  wire [RND_IDX_W-1:0] rnd_top_e6 = rnd_lpos_e6 + (rnd_dec_e6 ?
      (rnd_d128_e6 ? RND_SPAN_D128 : RND_SPAN_D64) : RND_SPAN_B128);

  wire [RND_EXT_W-1:0] rnd_below_l_e6;
  wire [RND_EXT_W-1:0] rnd_below_j_e6;
  wire [RND_EXT_W-1:0] rnd_below_i_e6;
  wire [RND_EXT_W-1:0] rnd_at_j_e6;
  wire [RND_EXT_W-1:0] rnd_at_i_e6;
  wire [RND_EXT_W-1:0] rnd_at_l_e6;
  wire [RND_EXT_W-1:0] rnd_at_m_e6;
  wire [RND_EXT_W-1:0] rnd_above_e6;
  wire [RND_EXT_W-1:0] rnd_lowref_e6;

  // Positions: l is the predicted round position, j = l - 1 and i = l - 2
  // lie below it, m = l + 1 is the round position after a carry out.
  generate
    for (bit_index = 0; bit_index < RND_EXT_W; bit_index = bit_index + 1) begin : g_mask
      localparam [RND_IDX_W-1:0] DIGIT_POS = bit_index[RND_IDX_W+1:2];
      localparam [RND_IDX_W-1:0] BIT_POS = bit_index[RND_IDX_W-1:0];
      localparam integer IN_DIGIT = bit_index & 3;
      localparam HALF_BIT = (IN_DIGIT == 0) || (IN_DIGIT == 2);
      localparam NINE_BIT = (IN_DIGIT == 0) || (IN_DIGIT == 3);

      wire [RND_IDX_W-1:0] pos = rnd_dec_e6 ? DIGIT_POS : BIT_POS;

      assign rnd_below_l_e6[bit_index] = pos < rnd_lpos_e6;
      assign rnd_below_j_e6[bit_index] = (pos + 9'd1) < rnd_lpos_e6;
      assign rnd_below_i_e6[bit_index] = (pos + 9'd2) < rnd_lpos_e6;
      assign rnd_at_j_e6[bit_index] = (pos + 9'd1) == rnd_lpos_e6;
      assign rnd_at_i_e6[bit_index] = (pos + 9'd2) == rnd_lpos_e6;
      assign rnd_at_l_e6[bit_index] = pos == rnd_lpos_e6;
      assign rnd_at_m_e6[bit_index] = pos == (rnd_lpos_e6 + 9'd1);
      if (bit_index == 0) begin : g_bottom
        assign rnd_above_e6[bit_index] = 1'b0;
      end else begin : g_upper
        assign rnd_above_e6[bit_index] = pos > rnd_top_e6;
      end

      // Low part of the selected sum when the exact part below l is zero
      assign rnd_lowref_e6[bit_index] =
          (rnd_mode_near_e6 & rnd_at_j_e6[bit_index] & (~rnd_dec_e6 | HALF_BIT)) |
          (rnd_mode_away_e6 & ~add_cextra_e6 & rnd_below_l_e6[bit_index] &
           (~rnd_dec_e6 | NINE_BIT));
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Digits around the round position
  // ---------------------------------------------------------------------------
  wire [RND_DIG_BITS-1:0] rnd_pick_j_e6 = pick(rnd_h_e6 & rnd_at_j_e6);
  wire [RND_DIG_BITS-1:0] rnd_pick_i_e6 = pick(rnd_h_e6 & rnd_at_i_e6);
  wire [RND_DIG_BITS-1:0] rnd_pick_l_e6 = pick(rnd_h_e6 & rnd_at_l_e6);
  wire [RND_DIG_BITS-1:0] rnd_pick_m_e6 = pick(rnd_h_e6 & rnd_at_m_e6);

  wire [RND_DIG_BITS-1:0] rnd_dig_j_e6 = rnd_dec_e6 ? rnd_pick_j_e6 : {3'd0, |rnd_pick_j_e6};
  wire [RND_DIG_BITS-1:0] rnd_dig_l_e6 = rnd_dec_e6 ? rnd_pick_l_e6 : {3'd0, |rnd_pick_l_e6};
  wire rnd_lsb_m_e6 = rnd_dec_e6 ? rnd_pick_m_e6[0] : |rnd_pick_m_e6;
  wire rnd_bit_i_e6 = |rnd_pick_i_e6;

  // Carry out past the predicted top position
  wire rnd_alt_e6 = |(rnd_h_e6 & rnd_above_e6);

  // Exact part below l nonzero, and the sums below j and i nonzero
  wire rnd_low_nz_e6 = |((rnd_h_e6 ^ rnd_lowref_e6) & rnd_below_l_e6);
  wire rnd_below_j_nz_e6 = |(rnd_h_e6 & rnd_below_j_e6);
  wire rnd_below_i_nz_e6 = |(rnd_h_e6 & rnd_below_i_e6);
  wire rnd_below_j_ones_e6 = &(rnd_h_e6 | ~rnd_below_j_e6);

  // ---------------------------------------------------------------------------
  // Carry of the injection into position l
  // ---------------------------------------------------------------------------
  // The selected sum is the exact integer part plus the constant plus an
  // extra unit for an away-from-zero sticky. k is the carry that this
  // addition pushed into position l.
  wire rnd_k_e6 = rnd_mode_near_e6 ? (rnd_dec_e6 ? (rnd_dig_j_e6 < 4'd5) : ~rnd_dig_j_e6[0]) :
      rnd_mode_away_e6 ? (add_cextra_e6 | rnd_low_nz_e6) : 1'b0;

  // ---------------------------------------------------------------------------
  // Predicted position l
  // ---------------------------------------------------------------------------
  // Near modes need the true round digit (h_j - 5), the other modes only
  // whether anything below l is nonzero.
  wire [RND_DIG_BITS-1:0] rnd_true_j_e6 = (rnd_dig_j_e6 < 4'd5) ? rnd_dig_j_e6 + 4'd5 :
      rnd_dig_j_e6 - 4'd5;
  wire [RND_RCLS_W-1:0] rnd_near_cls_e6 = rnd_dec_e6 ? digit_class(
      rnd_true_j_e6
  ) : (~rnd_dig_j_e6[0] ? RND_HALF : RND_ZERO);
  wire [RND_RCLS_W-1:0] rnd_pred_cls_e6 = rnd_mode_near_e6 ? rnd_near_cls_e6 :
      (rnd_low_nz_e6 ? RND_ABOVE : RND_ZERO);
  wire rnd_pred_sticky_e6 = rnd_mode_near_e6 ? (rnd_below_j_nz_e6 | add_sticky_e6) : add_sticky_e6;
  wire rnd_pred_lsb_e6 = rnd_dig_l_e6[0] ^ rnd_k_e6;
  wire rnd_pred_up_e6;

  rdq_rnd_dec u_dec_pred (
      .dec_rm    (iss_rm_e6),
      .dec_sign  (rnd_sign_e6),
      .dec_lsb   (rnd_pred_lsb_e6),
      .dec_round (rnd_pred_cls_e6),
      .dec_sticky(rnd_pred_sticky_e6),
      .dec_inc   (rnd_pred_up_e6)
  );

  // ---------------------------------------------------------------------------
  // Position m after a carry out
  // ---------------------------------------------------------------------------
  wire rnd_l_zero_e6 = rnd_dig_l_e6 == 4'd0;
  wire rnd_kk_e6 = rnd_k_e6 & rnd_l_zero_e6;
  wire [RND_DIG_BITS-1:0] rnd_true_l_e6 = ~rnd_k_e6 ? rnd_dig_l_e6 :
      (~rnd_dec_e6 ? {3'd0, ~rnd_dig_l_e6[0]} : (rnd_l_zero_e6 ? 4'd9 : rnd_dig_l_e6 - 4'd1));
  wire [RND_RCLS_W-1:0] rnd_alt_cls_e6 = rnd_dec_e6 ? digit_class(
      rnd_true_l_e6
  ) : (rnd_true_l_e6[0] ? RND_HALF : RND_ZERO);
  wire rnd_alt_sticky_e6 = rnd_low_nz_e6 | add_sticky_e6;
  wire rnd_alt_lsb_e6 = rnd_lsb_m_e6 ^ rnd_kk_e6;
  wire rnd_alt_up_e6;

  rdq_rnd_dec u_dec_alt (
      .dec_rm    (iss_rm_e6),
      .dec_sign  (rnd_sign_e6),
      .dec_lsb   (rnd_alt_lsb_e6),
      .dec_round (rnd_alt_cls_e6),
      .dec_sticky(rnd_alt_sticky_e6),
      .dec_inc   (rnd_alt_up_e6)
  );

  // ---------------------------------------------------------------------------
  // Correction of the truncated sum
  // ---------------------------------------------------------------------------
  // The injected sum is already rounded except in two cases: a ties-to-even
  // halfway result one above even (clear the last bit, which is odd) and a
  // lost multiplier carry (increment). After a carry out the sum is rounded
  // again one position higher and may need an increment.
  wire rnd_inc_e6 = rnd_alt_e6 ? (rnd_alt_up_e6 & ~rnd_kk_e6) : (rnd_pred_up_e6 & ~rnd_k_e6);
  wire rnd_clr_e6 = ~rnd_alt_e6 & ~rnd_pred_up_e6 & rnd_k_e6;
  wire rnd_inexact_e6 = rnd_low_nz_e6 | add_sticky_e6 | (rnd_alt_e6 & ~rnd_l_zero_e6);

  // ---------------------------------------------------------------------------
  // Truncated coefficient
  // ---------------------------------------------------------------------------
  wire [RND_SHAMT_W-1:0] rnd_rsh_e6 = rnd_dec_e6 ? {add_rpos_e6[RND_SHAMT_W-3:0], 2'b00} :
      add_rpos_e6;
  wire [RND_EXT_W+RDQ_COEF_W+RND_DIG_BITS-1:0] rnd_h_pad_e6 = {
    {(RDQ_COEF_W + RND_DIG_BITS) {1'b0}}, rnd_h_e6
  };
  wire [RDQ_COEF_W+RND_DIG_BITS-1:0] rnd_trunc_e6 = rnd_h_pad_e6[{
    1'b0, rnd_rsh_e6
  }+:RDQ_COEF_W+RND_DIG_BITS];
  wire [RDQ_COEF_W-1:0] rnd_t_pred_e6 = rnd_trunc_e6[RDQ_COEF_W-1:0];
  wire [RDQ_COEF_W-1:0] rnd_t_alt_e6 = rnd_dec_e6 ? rnd_trunc_e6[RDQ_COEF_W-1+RND_DIG_BITS:RND_DIG_BITS] :
      rnd_trunc_e6[RDQ_COEF_W:1];
  wire [RDQ_COEF_W-1:0] rnd_t_e6 = rnd_alt_e6 ? rnd_t_alt_e6 : rnd_t_pred_e6;

  // ---------------------------------------------------------------------------
  // Tininess
  // ---------------------------------------------------------------------------
  // Only a result rounded at the subnormal position can be tiny and inexact.
  // Decimal checks the exact value (before rounding): U = T - k below
  // 10^(P-1). Binary checks after rounding, so a result that rounds up to
  // 2^emin is still tiny unless rounding one bit lower reaches it too.
  wire [RND_DIG_BITS-1:0] rnd_top_dig_e6 = rnd_d128_e6 ?
      rnd_t_pred_e6[RDQ_DIG34*4-1-:RND_DIG_BITS] : rnd_t_pred_e6[RDQ_DIG16*4-1-:RND_DIG_BITS];
  wire rnd_rest_zero_e6 = rnd_d128_e6 ? ~|rnd_t_pred_e6[RDQ_DIG34*4-5:0] :
      ~|rnd_t_pred_e6[RDQ_DIG16*4-5:0];
  wire rnd_dec_small_e6 = (rnd_top_dig_e6 == 4'd0) |
      (rnd_k_e6 & (rnd_top_dig_e6 == 4'd1) & rnd_rest_zero_e6);
  wire rnd_bin_small_e6 = ~rnd_t_pred_e6[RDQ_BSIG_W-1] |
      (rnd_k_e6 & ~|rnd_t_pred_e6[RDQ_BSIG_W-2:0]);
  wire rnd_tiny_cand_e6 = add_lmin_e6 & ~rnd_alt_e6 &
      (rnd_dec_e6 ? rnd_dec_small_e6 : rnd_bin_small_e6);

  // Binary: exact bit j and the decision one bit lower
  wire rnd_fine_plain_e6 = ~rnd_mode_away_e6 | add_cextra_e6;
  wire rnd_true_jb_e6 = rnd_mode_near_e6 ? ~rnd_dig_j_e6[0] :
      (rnd_fine_plain_e6 ? rnd_dig_j_e6[0] : rnd_dig_j_e6[0] ^ rnd_below_j_ones_e6);
  wire [RND_RCLS_W-1:0] rnd_fine_cls_e6 = rnd_fine_plain_e6 ?
      (rnd_bit_i_e6 ? RND_HALF : RND_ZERO) : (rnd_below_j_ones_e6 ? RND_ZERO : RND_HALF);
  wire rnd_fine_sticky_e6 = rnd_fine_plain_e6 ? (rnd_below_i_nz_e6 | add_sticky_e6) : add_sticky_e6;
  wire rnd_fine_up_e6;

  rdq_rnd_dec u_dec_fine (
      .dec_rm    (iss_rm_e6),
      .dec_sign  (rnd_sign_e6),
      .dec_lsb   (1'b1),
      .dec_round (rnd_fine_cls_e6),
      .dec_sticky(rnd_fine_sticky_e6),
      .dec_inc   (rnd_fine_up_e6)
  );

  wire rnd_fine_reach_e6 = rnd_true_jb_e6 & rnd_fine_up_e6;

  // ---------------------------------------------------------------------------
  // Exponents
  // ---------------------------------------------------------------------------
  // Decimal q of the coefficient, binary biased exponent of the frame top
  wire [RDQ_EXP_W-1:0] rnd_lpos_ext_e6 = {{(RDQ_EXP_W - RND_POS_W) {1'b0}}, add_rpos_e6};
  wire [RDQ_EXP_W-1:0] rnd_ncnt_ext_e6 = {{(RDQ_EXP_W - RND_CNT_W) {1'b0}}, add_ncnt_e6};
  wire [RDQ_EXP_W-1:0] rnd_alt_ext_e6 = {{(RDQ_EXP_W - 1) {1'b0}}, rnd_alt_e6};
  wire [RDQ_EXP_W-1:0] rnd_base_e6 = add_exp_e6 + rnd_lpos_ext_e6 +
      (rnd_dec_e6 ? {RDQ_EXP_W{1'b0}} : RND_B128_TOFF);
  wire [RDQ_EXP_W-1:0] rnd_exp_r_e6 = rnd_base_e6 + rnd_alt_ext_e6;
  wire [RDQ_EXP_W-1:0] rnd_exp_n_e6 = rnd_base_e6 - rnd_ncnt_ext_e6;

  // ---------------------------------------------------------------------------
  // Normalizer path
  // ---------------------------------------------------------------------------
  // Binary subtraction with a shift of 0 or 1 and no carry out: exact, so the
  // injected constant below l is masked off before the left shift.
  wire [RDQ_WIN_W-1:0] rnd_norm_e6 = (rnd_hw_e6 & ~rnd_below_l_e6[RDQ_WIN_W-1:0]) << add_nsh_e6;
  wire rnd_use_norm_e6 = add_near_e6 & ~rnd_alt_e6;

  // ---------------------------------------------------------------------------
  // E6 to E7 register
  // ---------------------------------------------------------------------------
  reg [RDQ_COEF_W-1:0] rnd_t_e7;
  reg [RDQ_BSIG_W-1:0] rnd_tn_e7;
  reg rnd_next_e7;
  reg [RDQ_EXP_W-1:0] rnd_exp_r_e7;
  reg [RDQ_EXP_W-1:0] rnd_exp_n_e7;
  reg [RDQ_EXP_W-1:0] rnd_pref_e7;
  reg [RDQ_COEF_W-1:0] rnd_spec_pay_e7;
  reg rnd_inc_e7;
  reg rnd_clr_e7;
  reg rnd_inexact_e7;
  reg rnd_use_norm_e7;
  reg rnd_nlim_e7;
  reg rnd_sign_e7;
  reg rnd_sub_e7;
  reg rnd_tiny_cand_e7;
  reg rnd_fine_reach_e7;
  reg rnd_spec_e7;
  reg [RND_CLS_W-1:0] rnd_spec_class_e7;
  reg rnd_spec_sign_e7;
  reg [RDQ_FLAG_W-1:0] rnd_spec_flags_e7;

  always @(posedge clk) begin
    rnd_t_e7        <= rnd_t_e6;
    rnd_tn_e7       <= rnd_norm_e6[RND_BIN_TOP:RND_BIN_LOW];
    rnd_next_e7     <= rnd_norm_e6[RND_BIN_LOW-1];
    rnd_exp_r_e7    <= rnd_exp_r_e6;
    rnd_exp_n_e7    <= rnd_exp_n_e6;
    rnd_pref_e7     <= add_pref_e6;
    rnd_spec_pay_e7 <= add_spec_pay_e6;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rnd_inc_e7        <= 1'b0;
      rnd_clr_e7        <= 1'b0;
      rnd_inexact_e7    <= 1'b0;
      rnd_use_norm_e7   <= 1'b0;
      rnd_nlim_e7       <= 1'b0;
      rnd_sign_e7       <= 1'b0;
      rnd_sub_e7        <= 1'b0;
      rnd_tiny_cand_e7  <= 1'b0;
      rnd_fine_reach_e7 <= 1'b0;
      rnd_spec_e7       <= 1'b0;
      rnd_spec_class_e7 <= {RND_CLS_W{1'b0}};
      rnd_spec_sign_e7  <= 1'b0;
      rnd_spec_flags_e7 <= {RDQ_FLAG_W{1'b0}};
    end else begin
      rnd_inc_e7        <= rnd_inc_e6;
      rnd_clr_e7        <= rnd_clr_e6;
      rnd_inexact_e7    <= rnd_inexact_e6;
      rnd_use_norm_e7   <= rnd_use_norm_e6;
      rnd_nlim_e7       <= add_nlim_e6;
      rnd_sign_e7       <= rnd_sign_e6;
      rnd_sub_e7        <= add_sub_e6;
      rnd_tiny_cand_e7  <= rnd_tiny_cand_e6;
      rnd_fine_reach_e7 <= rnd_fine_reach_e6;
      rnd_spec_e7       <= add_spec_e6;
      rnd_spec_class_e7 <= add_spec_class_e6;
      rnd_spec_sign_e7  <= add_spec_sign_e6;
      rnd_spec_flags_e7 <= add_spec_flags_e6;
    end
  end

  // ===========================================================================
  // E7
  // ===========================================================================
  wire rnd_dec_e7 = (iss_format_e7 == RDQ_FMT_D64) | (iss_format_e7 == RDQ_FMT_D128);
  wire rnd_d128_e7 = iss_format_e7 == RDQ_FMT_D128;

  // ---------------------------------------------------------------------------
  // Increment
  // ---------------------------------------------------------------------------
  wire [RDQ_COEF_W-1:0] rnd_sum_e7;
  wire rnd_sum_cout_e7;

  rdq_rnd_inc #(
      .DIGITS(RDQ_DIG34)
  ) u_inc (
      .inc_dec (rnd_dec_e7),
      .inc_in  (rnd_t_e7),
      .inc_one (rnd_inc_e7),
      .inc_out (rnd_sum_e7),
      .inc_cout(rnd_sum_cout_e7)
  );

  wire [RDQ_COEF_W-1:0] rnd_r_e7 = {rnd_sum_e7[RDQ_COEF_W-1:1], rnd_sum_e7[0] & ~rnd_clr_e7};

  // Carry to P+1 digits or 114 bits: the coefficient becomes 10^(P-1) or
  // 2^112 and the exponent goes up by one.
  wire rnd_over_d64_e7 = rnd_r_e7[RDQ_DIG16*4+:RND_DIG_BITS] != 4'd0;
  wire rnd_rcarry_e7 = rnd_dec_e7 ? (rnd_d128_e7 ? rnd_sum_cout_e7 : rnd_over_d64_e7) :
      rnd_r_e7[RDQ_BSIG_W];

  wire [RDQ_COEF_W-1:0] rnd_one_top_e7 = rnd_dec_e7 ?
      (rnd_d128_e7 ? {4'd1, {(RDQ_DIG34 - 1) * 4{1'b0}}} :
       {{(RDQ_DIG34 - RDQ_DIG16) * 4{1'b0}}, 4'd1, {(RDQ_DIG16 - 1) * 4{1'b0}}}) :
      {{(RDQ_COEF_W - RDQ_BSIG_W) {1'b0}}, 1'b1, {(RDQ_BSIG_W - 1) {1'b0}}};
  wire [RDQ_COEF_W-1:0] rnd_coef_r_e7 = rnd_rcarry_e7 ? rnd_one_top_e7 : rnd_r_e7;
  wire [RDQ_EXP_W-1:0] rnd_exp_rc_e7 = rnd_exp_r_e7 + {{(RDQ_EXP_W - 1) {1'b0}}, rnd_rcarry_e7};

  // ---------------------------------------------------------------------------
  // Overflow value by attribute
  // ---------------------------------------------------------------------------
  wire rnd_of_inf_e7 = (iss_rm_e7 == RDQ_RM_RNE) | (iss_rm_e7 == RDQ_RM_RNA) |
      ((iss_rm_e7 == RDQ_RM_RUP) & ~rnd_sign_e7) | ((iss_rm_e7 == RDQ_RM_RDN) & rnd_sign_e7);

  // Exact zero of a subtraction: +0, or -0 toward minus infinity
  wire rnd_zero_sign_e7 = rnd_sub_e7 ? (iss_rm_e7 == RDQ_RM_RDN) : rnd_sign_e7;

  // ---------------------------------------------------------------------------
  // Decimal result
  // ---------------------------------------------------------------------------
  wire [RDQ_EXP_W-1:0] rnd_qmax_e7 = rnd_d128_e7 ? RND_D128_QMAX : RND_D64_QMAX;
  wire [RDQ_EXP_W-1:0] rnd_qmin_e7 = rnd_d128_e7 ? RND_D128_QMIN : RND_D64_QMIN;
  wire [RDQ_EXP_W-1:0] rnd_bias_e7 = rnd_d128_e7 ? RND_D128_BIAS : RND_D64_BIAS;

  wire [RND_CNT_W-1:0] rnd_lzc34_e7;
  wire rnd_lzc_zero_e7;
  wire rnd_zero_r_e7 = rnd_lzc_zero_e7;
  wire rnd_exact_zero_e7 = rnd_zero_r_e7 & ~rnd_inexact_e7;

  rdq_lzc_dig #(
      .DIGITS (RDQ_DIG34),
      .COUNT_W(RND_CNT_W)
  ) u_lzc_dig (
      .digits(rnd_coef_r_e7),
      .count (rnd_lzc34_e7),
      .zero  (rnd_lzc_zero_e7)
  );

  // Fold-down: pad with zeros to bring q down to qmax when the coefficient
  // still fits in P digits, else overflow.
  wire [RND_CNT_W-1:0] rnd_room_e7 = rnd_lzc34_e7 - (rnd_d128_e7 ? {RND_CNT_W{1'b0}} : RND_D64_GAP);
  wire signed [RDQ_EXP_W-1:0] rnd_qs_e7 = rnd_exp_rc_e7;
  wire signed [RDQ_EXP_W-1:0] rnd_qmax_s_e7 = rnd_qmax_e7;
  wire signed [RDQ_EXP_W-1:0] rnd_qmin_s_e7 = rnd_qmin_e7;
  wire rnd_dec_high_e7 = rnd_qs_e7 > rnd_qmax_s_e7;
  wire [RDQ_EXP_W-1:0] rnd_fold_e7 = rnd_exp_rc_e7 - rnd_qmax_e7;
  wire rnd_fold_ok_e7 = rnd_fold_e7 <= {{(RDQ_EXP_W - RND_CNT_W) {1'b0}}, rnd_room_e7};
  wire [RND_SHAMT_W-1:0] rnd_fold_sh_e7 = {rnd_fold_e7[RND_SHAMT_W-3:0], 2'b00};
  wire [RDQ_COEF_W-1:0] rnd_coef_fold_e7 = rnd_coef_r_e7 << rnd_fold_sh_e7;
  wire rnd_dec_of_e7 = ~rnd_zero_r_e7 & rnd_dec_high_e7 & ~rnd_fold_ok_e7;

  // A zero takes the preferred exponent (exact) or the rounded one, clamped
  wire signed [RDQ_EXP_W-1:0] rnd_zq_e7 = rnd_exact_zero_e7 ? rnd_pref_e7 : rnd_exp_rc_e7;
  wire [RDQ_EXP_W-1:0] rnd_zq_clamp_e7 = (rnd_zq_e7 > rnd_qmax_s_e7) ? rnd_qmax_e7 :
      (rnd_zq_e7 < rnd_qmin_s_e7) ? rnd_qmin_e7 : rnd_zq_e7;

  wire [RDQ_EXP_W-1:0] rnd_dec_q_e7 = rnd_zero_r_e7 ? rnd_zq_clamp_e7 :
      (rnd_dec_high_e7 ? rnd_qmax_e7 : rnd_exp_rc_e7);
  wire [RDQ_COEF_W-1:0] rnd_dec_coef_e7 = (rnd_dec_high_e7 & ~rnd_zero_r_e7) ? rnd_coef_fold_e7 :
      rnd_coef_r_e7;
  wire [RDQ_COEF_W-1:0] rnd_dec_max_e7 = rnd_d128_e7 ? {RDQ_DIG34{4'd9}} :
      {{(RDQ_DIG34 - RDQ_DIG16) * 4{1'b0}}, {RDQ_DIG16{4'd9}}};

  // ---------------------------------------------------------------------------
  // Binary result
  // ---------------------------------------------------------------------------
  wire signed [RDQ_EXP_W-1:0] rnd_bexp_s_e7 = rnd_exp_rc_e7;
  wire rnd_bin_of_e7 = ~rnd_use_norm_e7 & ~rnd_zero_r_e7 & (rnd_bexp_s_e7 > $signed(RND_B128_EMAX));
  wire rnd_bin_sub_e7 = ~rnd_coef_r_e7[RDQ_BSIG_W-1];
  wire [RDQ_EXP_W-1:0] rnd_bin_field_e7 = rnd_bin_sub_e7 ? {RDQ_EXP_W{1'b0}} : rnd_exp_rc_e7;

  // Normalizer: one more bit when the anticipated count was one short
  wire rnd_norm_fix_e7 = ~rnd_tn_e7[RDQ_BSIG_W-1] & ~rnd_nlim_e7;
  wire [RDQ_BSIG_W-1:0] rnd_tn_fix_e7 = rnd_norm_fix_e7 ? {rnd_tn_e7[RDQ_BSIG_W-2:0], rnd_next_e7} :
      rnd_tn_e7;
  wire [RDQ_EXP_W-1:0] rnd_en_fix_e7 = rnd_exp_n_e7 - {{(RDQ_EXP_W - 1) {1'b0}}, rnd_norm_fix_e7};
  wire rnd_norm_zero_e7 = ~|rnd_tn_e7;
  wire [RDQ_EXP_W-1:0] rnd_norm_field_e7 = rnd_tn_fix_e7[RDQ_BSIG_W-1] ? rnd_en_fix_e7 :
      {RDQ_EXP_W{1'b0}};

  wire rnd_bin_tiny_e7 = rnd_tiny_cand_e7 & ~(rnd_coef_r_e7[RDQ_BSIG_W-1] & rnd_fine_reach_e7);

  // ---------------------------------------------------------------------------
  // Result select
  // ---------------------------------------------------------------------------
  reg rnd_sign_e7_out;
  reg [RND_CLS_W-1:0] rnd_class_e7_out;
  reg [RDQ_COEF_W-1:0] rnd_coef_e7_out;
  reg [RDQ_EXP_W-1:0] rnd_exp_e7_out;
  reg [RDQ_FLAG_W-1:0] rnd_flags_e7_out;

  always @(*) begin
    rnd_sign_e7_out  = rnd_sign_e7;
    rnd_class_e7_out = RDQ_CL_NORM;
    rnd_coef_e7_out  = {RDQ_COEF_W{1'b0}};
    rnd_exp_e7_out   = {RDQ_EXP_W{1'b0}};
    rnd_flags_e7_out = {RDQ_FLAG_W{1'b0}};

    if (rnd_spec_e7) begin
      rnd_sign_e7_out  = rnd_spec_sign_e7;
      rnd_class_e7_out = rnd_spec_class_e7;
      rnd_coef_e7_out  = rnd_spec_pay_e7;
      rnd_exp_e7_out   = rnd_dec_e7 ? {RDQ_EXP_W{1'b0}} : RND_B128_INF;
      rnd_flags_e7_out = rnd_spec_flags_e7;
    end else if (rnd_dec_e7) begin
      rnd_flags_e7_out[RDQ_FLAG_NX] = rnd_inexact_e7 | rnd_dec_of_e7;
      rnd_flags_e7_out[RDQ_FLAG_UF] = rnd_tiny_cand_e7 & rnd_inexact_e7;
      rnd_flags_e7_out[RDQ_FLAG_OF] = rnd_dec_of_e7;
      if (rnd_dec_of_e7) begin
        rnd_class_e7_out = rnd_of_inf_e7 ? RDQ_CL_INF : RDQ_CL_NORM;
        rnd_coef_e7_out  = rnd_of_inf_e7 ? {RDQ_COEF_W{1'b0}} : rnd_dec_max_e7;
        rnd_exp_e7_out   = rnd_of_inf_e7 ? {RDQ_EXP_W{1'b0}} : rnd_qmax_e7 + rnd_bias_e7;
      end else begin
        rnd_class_e7_out = rnd_zero_r_e7 ? RDQ_CL_ZERO : RDQ_CL_NORM;
        rnd_coef_e7_out  = rnd_dec_coef_e7;
        rnd_exp_e7_out   = rnd_dec_q_e7 + rnd_bias_e7;
        if (rnd_exact_zero_e7) rnd_sign_e7_out = rnd_zero_sign_e7;
      end
    end else if (rnd_use_norm_e7) begin
      rnd_class_e7_out = rnd_norm_zero_e7 ? RDQ_CL_ZERO : RDQ_CL_NORM;
      rnd_coef_e7_out  = {{(RDQ_COEF_W - RDQ_BSIG_W) {1'b0}}, rnd_tn_fix_e7};
      rnd_exp_e7_out   = rnd_norm_field_e7;
      if (rnd_norm_zero_e7) rnd_sign_e7_out = rnd_zero_sign_e7;
    end else begin
      rnd_flags_e7_out[RDQ_FLAG_NX] = rnd_inexact_e7 | rnd_bin_of_e7;
      rnd_flags_e7_out[RDQ_FLAG_UF] = rnd_bin_tiny_e7 & rnd_inexact_e7;
      rnd_flags_e7_out[RDQ_FLAG_OF] = rnd_bin_of_e7;
      if (rnd_bin_of_e7) begin
        rnd_class_e7_out = rnd_of_inf_e7 ? RDQ_CL_INF : RDQ_CL_NORM;
        rnd_coef_e7_out  = rnd_of_inf_e7 ? {RDQ_COEF_W{1'b0}} :
            {{(RDQ_COEF_W - RDQ_BSIG_W) {1'b0}}, {RDQ_BSIG_W{1'b1}}};
        rnd_exp_e7_out = rnd_of_inf_e7 ? RND_B128_INF : RND_B128_EMAX;
      end else begin
        rnd_class_e7_out = rnd_zero_r_e7 ? RDQ_CL_ZERO : RDQ_CL_NORM;
        rnd_coef_e7_out  = {{(RDQ_COEF_W - RDQ_BSIG_W) {1'b0}}, rnd_coef_r_e7[RDQ_BSIG_W-1:0]};
        rnd_exp_e7_out   = rnd_bin_field_e7;
        if (rnd_exact_zero_e7) rnd_sign_e7_out = rnd_zero_sign_e7;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // E7 to E8 register
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    rnd_coef_e8 <= rnd_coef_e7_out;
    rnd_exp_e8  <= rnd_exp_e7_out;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rnd_sign_e8  <= 1'b0;
      rnd_class_e8 <= RDQ_CL_ZERO;
      rnd_flags_e8 <= {RDQ_FLAG_W{1'b0}};
    end else begin
      rnd_sign_e8  <= rnd_sign_e7_out;
      rnd_class_e8 <= rnd_class_e7_out;
      rnd_flags_e8 <= rnd_flags_e7_out;
    end
  end

endmodule
