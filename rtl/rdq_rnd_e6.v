// ============================================================================
// rdq_rnd_e6.v : round position and decision, stage E6
// ============================================================================
module rdq_rnd_e6 (
    clk,
    rst_n,
    iss_opcode_e6,
    iss_format_e6,
    iss_rm_e6,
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
    rnd_t_e7,
    rnd_tn_e7,
    rnd_next_e7,
    rnd_exp_c0_e7,
    rnd_exp_c1_e7,
    rnd_high_e7,
    rnd_fold_hz_e7,
    rnd_fold_lo_e7,
    rnd_qnz_e7,
    rnd_qz_e7,
    rnd_alt_e7,
    rnd_bof_e7,
    rnd_pref_q_e7,
    rnd_exp_n_e7,
    rnd_spec_pay_e7,
    rnd_spec_exp_e7,
    rnd_rint_t_e7,
    rnd_rpos_e7,
    rnd_brint_e7,
    rnd_dec_e7,
    rnd_d128_e7,
    rnd_d32_e7,
    rnd_top_e7,
    rnd_inc_e7,
    rnd_clr_e7,
    rnd_inexact_e7,
    rnd_use_norm_e7,
    rnd_nlim_e7,
    rnd_sign_e7,
    rnd_sub_e7,
    rnd_tiny_cand_e7,
    rnd_fine_reach_e7,
    rnd_spec_e7,
    rnd_spec_class_e7,
    rnd_spec_sign_e7,
    rnd_spec_flags_e7
);
  `include "rdq_defs.vh"
  `include "rdq_rnd.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [RDQ_OPC_W-1:0] iss_opcode_e6;
  input wire [RDQ_FMT_W-1:0] iss_format_e6;
  input wire [RDQ_RM_W-1:0] iss_rm_e6;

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

  output reg [RDQ_COEF_W-1:0] rnd_t_e7;
  output reg [RDQ_BSIG_W-1:0] rnd_tn_e7;
  output reg rnd_next_e7;
  output reg [RDQ_EXP_W-1:0] rnd_exp_c0_e7;
  output reg [RDQ_EXP_W-1:0] rnd_exp_c1_e7;
  output reg [1:0] rnd_high_e7;
  output reg [1:0] rnd_fold_hz_e7;
  output reg [2*RND_CNT_W-1:0] rnd_fold_lo_e7;
  output reg [2*RDQ_EXP_W-1:0] rnd_qnz_e7;
  output reg [2*RDQ_EXP_W-1:0] rnd_qz_e7;
  output reg rnd_alt_e7;
  output reg [1:0] rnd_bof_e7;
  output reg [RDQ_EXP_W-1:0] rnd_pref_q_e7;
  output reg [RDQ_EXP_W-1:0] rnd_exp_n_e7;
  output reg [RDQ_COEF_W-1:0] rnd_spec_pay_e7;
  output reg [RDQ_EXP_W-1:0] rnd_spec_exp_e7;
  output reg [RND_INT_W-1:0] rnd_rint_t_e7;
  output reg [RND_POS_W-1:0] rnd_rpos_e7;
  output reg rnd_brint_e7;
  output reg rnd_dec_e7;
  output reg rnd_d128_e7;
  output reg rnd_d32_e7;
  output reg [RND_TOPS-1:0] rnd_top_e7;
  output reg rnd_inc_e7;
  output reg rnd_clr_e7;
  output reg rnd_inexact_e7;
  output reg rnd_use_norm_e7;
  output reg rnd_nlim_e7;
  output reg rnd_sign_e7;
  output reg rnd_sub_e7;
  output reg rnd_tiny_cand_e7;
  output reg rnd_fine_reach_e7;
  output reg rnd_spec_e7;
  output reg [RND_CLS_W-1:0] rnd_spec_class_e7;
  output reg rnd_spec_sign_e7;
  output reg [RDQ_FLAG_W-1:0] rnd_spec_flags_e7;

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

  // ---------------------------------------------------------------------------
  // Candidate select
  // ---------------------------------------------------------------------------
  // A subtraction without end-around carry had |X| <= |Y|: HC holds Y - X
  // and the sign flips. Injection is off in those cases.
  // Integer conversions round a binary integer whatever the source format.
  reg rnd_int_e6;

  reg rnd_rint_op_e6;

  always @* begin
    case (iss_opcode_e6)
      RDQ_OP_CVTFS, RDQ_OP_CVTFU: rnd_int_e6 = 1'b1;
      default: rnd_int_e6 = 1'b0;
    endcase
    case (iss_opcode_e6)
      RDQ_OP_RINT, RDQ_OP_RINTX: rnd_rint_op_e6 = 1'b1;
      default: rnd_rint_op_e6 = 1'b0;
    endcase
  end

  // Conversions between the radixes round to the format of their opcode
  reg rnd_to_dec_e6;
  reg rnd_to_bin_e6;

  always @* begin
    case (iss_opcode_e6)
      RDQ_OP_CVTD32, RDQ_OP_CVTD64, RDQ_OP_CVTD128: rnd_to_dec_e6 = 1'b1;
      default: rnd_to_dec_e6 = 1'b0;
    endcase
    case (iss_opcode_e6)
      RDQ_OP_CVTB64, RDQ_OP_CVTB128: rnd_to_bin_e6 = 1'b1;
      default: rnd_to_bin_e6 = 1'b0;
    endcase
  end

  wire rnd_dec_fmt_e6 = ~rnd_to_bin_e6 &
      ((iss_format_e6 == RDQ_FMT_D64) | (iss_format_e6 == RDQ_FMT_D128));
  wire rnd_dec_e6 = ~rnd_int_e6 & (rnd_dec_fmt_e6 | rnd_to_dec_e6);
  // Narrowing rounds with the parameters of the narrower format
  reg rnd_cvtn_e6;

  always @* begin
    case (iss_opcode_e6)
      RDQ_OP_CVTN: rnd_cvtn_e6 = 1'b1;
      default: rnd_cvtn_e6 = 1'b0;
    endcase
  end

  wire rnd_d128_e6 = ((iss_format_e6 == RDQ_FMT_D128) & ~rnd_cvtn_e6) |
      (iss_opcode_e6 == RDQ_OP_CVTD128);
  wire rnd_d32_e6 = ((iss_format_e6 == RDQ_FMT_D64) & rnd_cvtn_e6) |
      (iss_opcode_e6 == RDQ_OP_CVTD32);
  wire rnd_b64_e6 = ((iss_format_e6 == RDQ_FMT_B128) & rnd_cvtn_e6) |
      (iss_opcode_e6 == RDQ_OP_CVTB64);

  // One-hot result precision for the E7 carry and its power of the radix
  wire [RND_TOPS-1:0] rnd_top_e6;

  assign rnd_top_e6[RND_TOP_D128] = rnd_dec_e6 & rnd_d128_e6;
  assign rnd_top_e6[RND_TOP_D64]  = rnd_dec_e6 & ~rnd_d128_e6 & ~rnd_d32_e6;
  assign rnd_top_e6[RND_TOP_D32]  = rnd_dec_e6 & rnd_d32_e6;
  assign rnd_top_e6[RND_TOP_B128] = ~rnd_dec_e6 & ~rnd_b64_e6;
  assign rnd_top_e6[RND_TOP_B64]  = ~rnd_dec_e6 & rnd_b64_e6;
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
  // Entry k of a thermometer is set when position k - 2 lies below l, so the
  // two entries under position 0 are always set. Digit and bit thermometers
  // depend on l alone, and the format only picks between them per bit.
  localparam integer RND_DTHERM_W = RND_EXT_DIG + 4;
  localparam integer RND_BTHERM_W = RND_EXT_W + 4;

  wire [RND_DTHERM_W-1:0] rnd_dtherm_e6;
  wire [RND_BTHERM_W-1:0] rnd_btherm_e6;

  generate
    for (bit_index = 0; bit_index < RND_BTHERM_W; bit_index = bit_index + 1) begin : g_therm
      localparam integer POS_VALUE = bit_index - 2;
      localparam [RND_POS_W-1:0] POS = POS_VALUE[RND_POS_W-1:0];

      if (bit_index < 2) begin : g_under
        assign rnd_btherm_e6[bit_index] = 1'b1;
      end else begin : g_pos
        assign rnd_btherm_e6[bit_index] = POS < add_rpos_e6;
      end
    end
  endgenerate

  assign rnd_dtherm_e6 = rnd_btherm_e6[RND_DTHERM_W-1:0];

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
      localparam integer DIGIT_POS = bit_index / 4;
      localparam integer IN_DIGIT = bit_index & 3;
      localparam HALF_BIT = (IN_DIGIT == 0) || (IN_DIGIT == 2);
      localparam NINE_BIT = (IN_DIGIT == 0) || (IN_DIGIT == 3);

      // Thermometer entries of positions p - 2 to p + 2
      wire [4:0] dwin = rnd_dtherm_e6[DIGIT_POS+:5];
      wire [4:0] bwin = rnd_btherm_e6[bit_index+:5];
      wire [4:0] win = rnd_dec_e6 ? dwin : bwin;

      wire dec_above_d128;
      wire dec_above_d64;
      wire dec_above_d32;
      wire bin_above;
      wire bin_above_b64;

      assign rnd_below_l_e6[bit_index] = win[2];
      assign rnd_below_j_e6[bit_index] = win[3];
      assign rnd_below_i_e6[bit_index] = win[4];
      assign rnd_at_j_e6[bit_index] = win[2] & ~win[3];
      assign rnd_at_i_e6[bit_index] = win[3] & ~win[4];
      assign rnd_at_l_e6[bit_index] = win[1] & ~win[2];
      assign rnd_at_m_e6[bit_index] = win[0] & ~win[1];

      // Above the top position l + span
      if (DIGIT_POS > RND_SPAN_D128_VALUE) begin : g_d128_above
        assign dec_above_d128 = ~rnd_dtherm_e6[DIGIT_POS-RND_SPAN_D128_VALUE+1];
      end else begin : g_d128_below
        assign dec_above_d128 = 1'b0;
      end
      if (DIGIT_POS > RND_SPAN_D64_VALUE) begin : g_d64_above
        assign dec_above_d64 = ~rnd_dtherm_e6[DIGIT_POS-RND_SPAN_D64_VALUE+1];
      end else begin : g_d64_below
        assign dec_above_d64 = 1'b0;
      end
      if (DIGIT_POS > RND_SPAN_D32_VALUE) begin : g_d32_above
        assign dec_above_d32 = ~rnd_dtherm_e6[DIGIT_POS-RND_SPAN_D32_VALUE+1];
      end else begin : g_d32_below
        assign dec_above_d32 = 1'b0;
      end
      if (bit_index > RND_SPAN_B128_VALUE) begin : g_bin_above
        assign bin_above = ~rnd_btherm_e6[bit_index-RND_SPAN_B128_VALUE+1];
      end else begin : g_bin_below
        assign bin_above = 1'b0;
      end
      if (bit_index > RND_SPAN_B64_VALUE) begin : g_b64_above
        assign bin_above_b64 = ~rnd_btherm_e6[bit_index-RND_SPAN_B64_VALUE+1];
      end else begin : g_b64_below
        assign bin_above_b64 = 1'b0;
      end

      assign rnd_above_e6[bit_index] = rnd_dec_e6 ?
          (rnd_d128_e6 ? dec_above_d128 : rnd_d32_e6 ? dec_above_d32 : dec_above_d64) :
          (rnd_b64_e6 ? bin_above_b64 : bin_above);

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
  // The zero pad covers the largest shift, so every index reads inside the
  // vector and a position past the window reads zeros.
  localparam integer RND_PAD_W = (1 << RND_SHAMT_W) + RDQ_COEF_W + RND_DIG_BITS - 1;

  wire [RND_SHAMT_W-1:0] rnd_rsh_e6 = rnd_dec_e6 ? {add_rpos_e6[RND_SHAMT_W-3:0], 2'b00} :
      add_rpos_e6;
  wire [RND_PAD_W-1:0] rnd_h_pad_e6 = {{(RND_PAD_W - RND_EXT_W) {1'b0}}, rnd_h_e6};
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
  // Each precision is checked on its own and the one-hot select comes last.
  // The top digit or bit of a precision sits at l + span, so its masks come
  // from the thermometers like those above, and the test reads the selected
  // sum directly instead of the shifted coefficient.
  wire [RND_TOPS-1:0] rnd_small_e6;

  genvar top;
  generate
    for (top = 0; top < RND_TOPS; top = top + 1) begin : g_small
      localparam DEC = (top == RND_TOP_D128) || (top == RND_TOP_D64) || (top == RND_TOP_D32);
      localparam integer SPAN = (top == RND_TOP_D128) ? RND_SPAN_D128_VALUE :
          (top == RND_TOP_D64) ? RND_SPAN_D64_VALUE : (top == RND_TOP_D32) ? RND_SPAN_D32_VALUE :
          (top == RND_TOP_B128) ? RND_SPAN_B128_VALUE : RND_SPAN_B64_VALUE;

      wire [RND_EXT_W-1:0] at_top;
      wire [RND_EXT_W-1:0] at_rest;

      for (bit_index = 0; bit_index < RND_EXT_W; bit_index = bit_index + 1) begin : g_bit
        localparam integer POS = DEC ? bit_index / RND_DIG_BITS : bit_index;
        localparam integer LOW = POS - SPAN;

        // Thermometer entries k = LOW + 1, LOW + 2 and POS + 2, set when
        // position k - 2 lies below l. Negative positions always do.
        wire [RND_BTHERM_W-1:0] therm;
        wire below_low_m1;
        wire below_low;
        wire below_pos = therm[POS+2];

        if (DEC) begin : g_dec
          assign therm = {{(RND_BTHERM_W - RND_DTHERM_W) {1'b0}}, rnd_dtherm_e6};
        end else begin : g_bin
          assign therm = rnd_btherm_e6;
        end
        if (LOW + 1 < 2) begin : g_m1_under
          assign below_low_m1 = 1'b1;
        end else begin : g_m1_pos
          assign below_low_m1 = therm[LOW+1];
        end
        if (LOW + 2 < 2) begin : g_low_under
          assign below_low = 1'b1;
        end else begin : g_low_pos
          assign below_low = therm[LOW+2];
        end

        assign at_top[bit_index]  = below_low_m1 & ~below_low;
        assign at_rest[bit_index] = below_low & ~below_pos;
      end

      wire [RND_DIG_BITS-1:0] lead = pick(rnd_h_e6 & at_top);
      wire rest_zero = ~|(rnd_h_e6 & at_rest);
      wire lead_zero = DEC ? (lead == 4'd0) : ~|lead;
      wire lead_one = DEC ? (lead == 4'd1) : |lead;

      assign rnd_small_e6[top] = lead_zero | (rnd_k_e6 & lead_one & rest_zero);
    end
  endgenerate

  wire rnd_tiny_cand_e6 = add_lmin_e6 & ~rnd_alt_e6 & (|(rnd_small_e6 & rnd_top_e6));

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
  // Decimal q of the coefficient, binary biased exponent of the frame top.
  // The rounded exponent is base + alt + carry, with alt known late in E6
  // and the carry in E7. The three sums are formed and checked against the
  // limits here, and alt and the carry only pick among them.
  wire [RDQ_EXP_W-1:0] rnd_lpos_ext_e6 = {{(RDQ_EXP_W - RND_POS_W) {1'b0}}, add_rpos_e6};
  wire [RDQ_EXP_W-1:0] rnd_ncnt_ext_e6 = {{(RDQ_EXP_W - RND_CNT_W) {1'b0}}, add_ncnt_e6};
  wire [RDQ_EXP_W-1:0] rnd_base_e6 = add_exp_e6 + rnd_lpos_ext_e6 +
      (rnd_dec_e6 ? {RDQ_EXP_W{1'b0}} : RND_B128_TOFF);
  wire [RDQ_EXP_W-1:0] rnd_exp_n_e6 = rnd_base_e6 - rnd_ncnt_ext_e6;

  wire [RDQ_EXP_W-1:0] rnd_qmax_e6 = rnd_d128_e6 ? RND_D128_QMAX :
      rnd_d32_e6 ? RND_D32_QMAX : RND_D64_QMAX;
  wire [RDQ_EXP_W-1:0] rnd_qmin_e6 = rnd_d128_e6 ? RND_D128_QMIN :
      rnd_d32_e6 ? RND_D32_QMIN : RND_D64_QMIN;
  wire [RDQ_EXP_W-1:0] rnd_bias_e6 = rnd_d128_e6 ? RND_D128_BIAS :
      rnd_d32_e6 ? RND_D32_BIAS : RND_D64_BIAS;
  wire [RDQ_EXP_W-1:0] rnd_qmax_b_e6 = rnd_d128_e6 ? RND_D128_QMAX_B :
      rnd_d32_e6 ? RND_D32_QMAX_B : RND_D64_QMAX_B;
  // The binary exponent candidates leave as binary64 fields when narrowing
  wire [RDQ_EXP_W-1:0] rnd_bin_flip_e6 = {
    {(RDQ_EXP_W - RND_B64_FLIP_BIT - 1) {1'b0}}, rnd_b64_e6, {RND_B64_FLIP_BIT{1'b0}}
  };
  wire signed [RDQ_EXP_W-1:0] rnd_bmax_s_e6 = rnd_b64_e6 ? RND_B64_EMAX : RND_B128_EMAX;
  wire signed [RDQ_EXP_W-1:0] rnd_qmax_s_e6 = rnd_qmax_e6;
  wire signed [RDQ_EXP_W-1:0] rnd_qmin_s_e6 = rnd_qmin_e6;

  // Exact zero: the preferred exponent, clamped and biased
  wire signed [RDQ_EXP_W-1:0] rnd_pref_s_e6 = add_pref_e6;
  wire [RDQ_EXP_W-1:0] rnd_pref_clamp_e6 = (rnd_pref_s_e6 > rnd_qmax_s_e6) ? rnd_qmax_e6 :
      (rnd_pref_s_e6 < rnd_qmin_s_e6) ? rnd_qmin_e6 : add_pref_e6;
  wire [RDQ_EXP_W-1:0] rnd_pref_q_e6 = rnd_pref_clamp_e6 + rnd_bias_e6;

  // Candidates base + 0, 1 and 2
  localparam integer RND_EXP_CANDS = 3;

  wire [RND_EXP_CANDS*RDQ_EXP_W-1:0] rnd_cand_exp_e6;
  wire [RND_EXP_CANDS-1:0] rnd_cand_high_e6;
  wire [RND_EXP_CANDS-1:0] rnd_cand_fold_hz_e6;
  wire [RND_EXP_CANDS*RND_CNT_W-1:0] rnd_cand_fold_lo_e6;
  wire [2*RDQ_EXP_W-1:0] rnd_cand_qz_e6;
  wire [RND_EXP_CANDS*RDQ_EXP_W-1:0] rnd_cand_qnz_e6;
  wire [RND_EXP_CANDS-1:0] rnd_cand_bof_e6;

  genvar cand;
  generate
    for (cand = 0; cand < RND_EXP_CANDS; cand = cand + 1) begin : g_cand
      localparam integer BIN_OFF_VALUE = RND_B128_TOFF_VALUE + cand;
      localparam [RDQ_EXP_W-1:0] DEC_OFF = cand;
      localparam [RDQ_EXP_W-1:0] BIN_OFF = BIN_OFF_VALUE[RDQ_EXP_W-1:0];
      localparam integer D128_BOFF_VALUE = RDQ_D128_BIAS + cand;
      localparam integer D64_BOFF_VALUE = RDQ_D64_BIAS + cand;
      localparam integer D32_BOFF_VALUE = RDQ_D32_BIAS + cand;
      localparam [RDQ_EXP_W-1:0] D128_BOFF = D128_BOFF_VALUE[RDQ_EXP_W-1:0];
      localparam [RDQ_EXP_W-1:0] D64_BOFF = D64_BOFF_VALUE[RDQ_EXP_W-1:0];
      localparam [RDQ_EXP_W-1:0] D32_BOFF = D32_BOFF_VALUE[RDQ_EXP_W-1:0];

      wire [RDQ_EXP_W-1:0] exp = add_exp_e6 + rnd_lpos_ext_e6 + (rnd_dec_e6 ? DEC_OFF : BIN_OFF);

      // Biased q formed beside the limit checks, not after the clamp
      wire [RDQ_EXP_W-1:0] boff = rnd_d128_e6 ? D128_BOFF : rnd_d32_e6 ? D32_BOFF : D64_BOFF;
      wire [RDQ_EXP_W-1:0] biased = add_exp_e6 + rnd_lpos_ext_e6 + boff;
      wire signed [RDQ_EXP_W-1:0] exp_s = exp;
      wire high = exp_s > rnd_qmax_s_e6;
      wire [RDQ_EXP_W-1:0] fold = exp - rnd_qmax_e6;

      assign rnd_cand_exp_e6[cand*RDQ_EXP_W+:RDQ_EXP_W] = exp ^ rnd_bin_flip_e6;
      assign rnd_cand_high_e6[cand] = high;
      assign rnd_cand_fold_hz_e6[cand] = fold[RDQ_EXP_W-1:RND_CNT_W] == {(RDQ_EXP_W - RND_CNT_W) {1'b0}};
      assign rnd_cand_fold_lo_e6[cand*RND_CNT_W+:RND_CNT_W] = fold[RND_CNT_W-1:0];
      if (cand < 2) begin : g_zero
        assign rnd_cand_qz_e6[cand*RDQ_EXP_W+:RDQ_EXP_W] = high ? rnd_qmax_b_e6 :
            (exp_s < rnd_qmin_s_e6) ? {RDQ_EXP_W{1'b0}} : biased;
      end
      assign rnd_cand_qnz_e6[cand*RDQ_EXP_W+:RDQ_EXP_W] = high ? rnd_qmax_b_e6 : biased;
      assign rnd_cand_bof_e6[cand] = exp_s > rnd_bmax_s_e6;
    end
  endgenerate

  // Without (c0) and with (c1) a carry out of the increment in E7
  wire [RDQ_EXP_W-1:0] rnd_exp_c0_e6 = rnd_alt_e6 ? rnd_cand_exp_e6[RDQ_EXP_W+:RDQ_EXP_W] :
      rnd_cand_exp_e6[0+:RDQ_EXP_W];
  wire [RDQ_EXP_W-1:0] rnd_exp_c1_e6 = rnd_alt_e6 ? rnd_cand_exp_e6[2*RDQ_EXP_W+:RDQ_EXP_W] :
      rnd_cand_exp_e6[RDQ_EXP_W+:RDQ_EXP_W];
  wire [1:0] rnd_high_e6 = rnd_alt_e6 ? rnd_cand_high_e6[2:1] : rnd_cand_high_e6[1:0];
  wire [1:0] rnd_fold_hz_e6 = rnd_alt_e6 ? rnd_cand_fold_hz_e6[2:1] : rnd_cand_fold_hz_e6[1:0];
  wire [2*RND_CNT_W-1:0] rnd_fold_lo_e6 = rnd_alt_e6 ?
      rnd_cand_fold_lo_e6[RND_CNT_W+:2*RND_CNT_W] : rnd_cand_fold_lo_e6[0+:2*RND_CNT_W];
  wire [2*RDQ_EXP_W-1:0] rnd_qnz_e6 = rnd_alt_e6 ? rnd_cand_qnz_e6[RDQ_EXP_W+:2*RDQ_EXP_W] :
      rnd_cand_qnz_e6[0+:2*RDQ_EXP_W];
  wire [1:0] rnd_bof_e6 = rnd_alt_e6 ? rnd_cand_bof_e6[2:1] : rnd_cand_bof_e6[1:0];

  // ---------------------------------------------------------------------------
  // Binary round to integral
  // ---------------------------------------------------------------------------
  // The operand keeps its frame and l marks its units bit, so the rounded
  // value is the selected sum with the bits below l cleared. Injection never
  // leaves an increment on this path, only the ties-to-even clear at l.
  wire rnd_brint_e6 = rnd_rint_op_e6 & (iss_format_e6 == RDQ_FMT_B128);
  wire [RND_INT_W-1:0] rnd_rint_t_e6 = rnd_h_e6[RDQ_WIN_W-1:RND_BIN_LOW] &
      ~rnd_below_l_e6[RDQ_WIN_W-1:RND_BIN_LOW];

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
  always @(posedge clk) begin
    rnd_t_e7        <= rnd_t_e6;
    rnd_tn_e7       <= rnd_norm_e6[RND_BIN_TOP:RND_BIN_LOW];
    rnd_next_e7     <= rnd_norm_e6[RND_BIN_LOW-1];
    rnd_exp_c0_e7   <= rnd_exp_c0_e6;
    rnd_exp_c1_e7   <= rnd_exp_c1_e6;
    rnd_high_e7     <= rnd_high_e6;
    rnd_fold_hz_e7  <= rnd_fold_hz_e6;
    rnd_fold_lo_e7  <= rnd_fold_lo_e6;
    rnd_qnz_e7      <= rnd_qnz_e6;
    rnd_qz_e7       <= rnd_cand_qz_e6;
    rnd_alt_e7      <= rnd_alt_e6;
    rnd_bof_e7      <= rnd_bof_e6;
    rnd_pref_q_e7   <= rnd_pref_q_e6;
    rnd_exp_n_e7    <= rnd_exp_n_e6;
    rnd_spec_pay_e7 <= add_spec_pay_e6;
    rnd_spec_exp_e7 <= add_pref_e6;
    rnd_rint_t_e7   <= rnd_rint_t_e6;
    rnd_rpos_e7     <= add_rpos_e6;
  end

  // The format flags reset to those of the reset format (decimal32)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rnd_dec_e7        <= 1'b0;
      rnd_d128_e7       <= 1'b0;
      rnd_d32_e7        <= 1'b0;
      rnd_top_e7        <= {RND_TOPS{1'b0}};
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
      rnd_brint_e7      <= 1'b0;
      rnd_spec_class_e7 <= {RND_CLS_W{1'b0}};
      rnd_spec_sign_e7  <= 1'b0;
      rnd_spec_flags_e7 <= {RDQ_FLAG_W{1'b0}};
    end else begin
      rnd_dec_e7        <= rnd_dec_e6;
      rnd_d128_e7       <= rnd_d128_e6;
      rnd_d32_e7        <= rnd_d32_e6;
      rnd_top_e7        <= rnd_top_e6;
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
      rnd_brint_e7      <= rnd_brint_e6;
      rnd_spec_class_e7 <= add_spec_class_e6;
      rnd_spec_sign_e7  <= add_spec_sign_e6;
      rnd_spec_flags_e7 <= add_spec_flags_e6;
    end
  end

endmodule
