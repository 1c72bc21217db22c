// ============================================================================
// rdq_rnd_e7.v : increment and result select, stage E7
// ============================================================================
module rdq_rnd_e7 (
    clk,
    rst_n,
    iss_opcode_e7,
    iss_format_e7,
    iss_rm_e7,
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
    rnd_spec_flags_e7,
    rnd_sign_e8,
    rnd_class_e8,
    rnd_coef_e8,
    rnd_exp_e8,
    rnd_flags_e8
);
  `include "rdq_defs.vh"
  `include "rdq_rnd.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [RDQ_OPC_W-1:0] iss_opcode_e7;
  input wire [RDQ_FMT_W-1:0] iss_format_e7;
  input wire [RDQ_RM_W-1:0] iss_rm_e7;

  input wire [RDQ_COEF_W-1:0] rnd_t_e7;
  input wire [RDQ_BSIG_W-1:0] rnd_tn_e7;
  input wire rnd_next_e7;
  input wire [RDQ_EXP_W-1:0] rnd_exp_c0_e7;
  input wire [RDQ_EXP_W-1:0] rnd_exp_c1_e7;
  input wire [1:0] rnd_high_e7;
  input wire [1:0] rnd_fold_hz_e7;
  input wire [2*RND_CNT_W-1:0] rnd_fold_lo_e7;
  input wire [2*RDQ_EXP_W-1:0] rnd_qnz_e7;
  input wire [2*RDQ_EXP_W-1:0] rnd_qz_e7;
  input wire rnd_alt_e7;
  input wire [1:0] rnd_bof_e7;
  input wire [RDQ_EXP_W-1:0] rnd_pref_q_e7;
  input wire [RDQ_EXP_W-1:0] rnd_exp_n_e7;
  input wire [RDQ_COEF_W-1:0] rnd_spec_pay_e7;
  input wire [RDQ_EXP_W-1:0] rnd_spec_exp_e7;
  input wire [RND_INT_W-1:0] rnd_rint_t_e7;
  input wire [RND_POS_W-1:0] rnd_rpos_e7;
  input wire rnd_brint_e7;
  input wire rnd_dec_e7;
  input wire rnd_d128_e7;
  input wire rnd_d32_e7;
  input wire [RND_TOPS-1:0] rnd_top_e7;
  input wire rnd_inc_e7;
  input wire rnd_clr_e7;
  input wire rnd_inexact_e7;
  input wire rnd_use_norm_e7;
  input wire rnd_nlim_e7;
  input wire rnd_sign_e7;
  input wire rnd_sub_e7;
  input wire rnd_tiny_cand_e7;
  input wire rnd_fine_reach_e7;
  input wire rnd_spec_e7;
  input wire [RND_CLS_W-1:0] rnd_spec_class_e7;
  input wire rnd_spec_sign_e7;
  input wire [RDQ_FLAG_W-1:0] rnd_spec_flags_e7;

  output reg rnd_sign_e8;
  output reg [RND_CLS_W-1:0] rnd_class_e8;
  output reg [RDQ_COEF_W-1:0] rnd_coef_e8;
  output reg [RDQ_EXP_W-1:0] rnd_exp_e8;
  output reg [RDQ_FLAG_W-1:0] rnd_flags_e8;

  // ---------------------------------------------------------------------------
  // Result format
  // ---------------------------------------------------------------------------
  // The datapath uses the format flags registered in E6, which equal a
  // decode of the E7 control line and spare its fanout. The result select
  // is early enough to decode the port.
  reg rnd_int_e7;
  reg rnd_to_dec_e7;
  reg rnd_to_bin_e7;

  always @* begin
    case (iss_opcode_e7)
      RDQ_OP_CVTFS, RDQ_OP_CVTFU: rnd_int_e7 = 1'b1;
      default: rnd_int_e7 = 1'b0;
    endcase
    case (iss_opcode_e7)
      RDQ_OP_CVTD32, RDQ_OP_CVTD64, RDQ_OP_CVTD128: rnd_to_dec_e7 = 1'b1;
      default: rnd_to_dec_e7 = 1'b0;
    endcase
    case (iss_opcode_e7)
      RDQ_OP_CVTB64, RDQ_OP_CVTB128: rnd_to_bin_e7 = 1'b1;
      default: rnd_to_bin_e7 = 1'b0;
    endcase
  end

  wire rnd_out_dec_e7 = ~rnd_int_e7 & (rnd_to_dec_e7 | (~rnd_to_bin_e7 &
      ((iss_format_e7 == RDQ_FMT_D64) | (iss_format_e7 == RDQ_FMT_D128))));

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

  // Carry to P+1 digits or p+1 bits: the coefficient becomes 10^(P-1) or
  // 2^(p-1) and the exponent goes up by one.
  wire rnd_over_d64_e7 = rnd_r_e7[RDQ_DIG16*4+:RND_DIG_BITS] != 4'd0;
  wire rnd_over_d32_e7 = rnd_r_e7[RDQ_DIG7*4+:RND_DIG_BITS] != 4'd0;
  wire rnd_rcarry_e7 = (rnd_top_e7[RND_TOP_D128] & rnd_sum_cout_e7) |
      (rnd_top_e7[RND_TOP_D64] & rnd_over_d64_e7) | (rnd_top_e7[RND_TOP_D32] & rnd_over_d32_e7) |
      (rnd_top_e7[RND_TOP_B128] & rnd_r_e7[RDQ_BSIG_W]) |
      (rnd_top_e7[RND_TOP_B64] & rnd_r_e7[RND_B64_SIG_W]);

  wire [RDQ_COEF_W-1:0] rnd_one_top_e7 =
      ({{(RDQ_COEF_W - 1) {1'b0}}, rnd_top_e7[RND_TOP_D128]} << (4 * (RDQ_DIG34 - 1))) |
      ({{(RDQ_COEF_W - 1) {1'b0}}, rnd_top_e7[RND_TOP_D64]} << (4 * (RDQ_DIG16 - 1))) |
      ({{(RDQ_COEF_W - 1) {1'b0}}, rnd_top_e7[RND_TOP_D32]} << (4 * (RDQ_DIG7 - 1))) |
      ({{(RDQ_COEF_W - 1) {1'b0}}, rnd_top_e7[RND_TOP_B128]} << (RDQ_BSIG_W - 1)) |
      ({{(RDQ_COEF_W - 1) {1'b0}}, rnd_top_e7[RND_TOP_B64]} << (RND_B64_SIG_W - 1));
  wire [RDQ_COEF_W-1:0] rnd_coef_r_e7 = rnd_rcarry_e7 ? rnd_one_top_e7 : rnd_r_e7;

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
  wire [RDQ_EXP_W-1:0] rnd_qmax_b_e7 = rnd_d128_e7 ? RND_D128_QMAX_B :
      rnd_d32_e7 ? RND_D32_QMAX_B : RND_D64_QMAX_B;

  wire [RND_CNT_W-1:0] rnd_fold_lo_c0_e7 = rnd_fold_lo_e7[0+:RND_CNT_W];
  wire [RND_CNT_W-1:0] rnd_fold_lo_c1_e7 = rnd_fold_lo_e7[RND_CNT_W+:RND_CNT_W];

  // Fold-down: pad with zeros to bring q down to qmax when the coefficient
  // still fits in P digits, else overflow. A fold by f digits fits when no
  // digit from P - f up is set. The mask of those digits comes from
  // registers alone, so only an OR of the sum's digits follows the
  // increment, where a digit count and a subtraction were before.
  wire [RDQ_DIG34-1:0] rnd_r_nz_e7;
  wire [RDQ_DIG34-1:0] rnd_fold_mask_e7;

  genvar digit;
  generate
    for (digit = 0; digit < RDQ_DIG34; digit = digit + 1) begin : g_fold
      localparam integer NEED128 = RDQ_DIG34 - digit;
      localparam integer NEED64 = RDQ_DIG16 - digit;
      localparam integer NEED32 = RDQ_DIG7 - digit;

      // Digits at and above P are always in the mask
      wire reach128 = rnd_fold_lo_c0_e7 >= NEED128[RND_CNT_W-1:0];
      wire reach64;
      wire reach32;

      if (digit < RDQ_DIG16) begin : g_in64
        assign reach64 = rnd_fold_lo_c0_e7 >= NEED64[RND_CNT_W-1:0];
      end else begin : g_over64
        assign reach64 = 1'b1;
      end
      if (digit < RDQ_DIG7) begin : g_in32
        assign reach32 = rnd_fold_lo_c0_e7 >= NEED32[RND_CNT_W-1:0];
      end else begin : g_over32
        assign reach32 = 1'b1;
      end

      assign rnd_r_nz_e7[digit] = |rnd_r_e7[4*digit+:4];
      assign rnd_fold_mask_e7[digit] = rnd_d128_e7 ? reach128 : rnd_d32_e7 ? reach32 : reach64;
    end
  endgenerate

  wire rnd_zero_r_e7 = ~rnd_rcarry_e7 & ~|rnd_r_nz_e7;
  wire rnd_exact_zero_e7 = rnd_zero_r_e7 & ~rnd_inexact_e7;

  wire rnd_fold_ok_c0_e7 = rnd_fold_hz_e7[0] & ~|(rnd_r_nz_e7 & rnd_fold_mask_e7);
  wire rnd_fold_ok_c1_e7 = rnd_fold_hz_e7[1] & (rnd_fold_lo_c1_e7 == {RND_CNT_W{1'b0}});
  wire rnd_fold_ok_e7 = rnd_rcarry_e7 ? rnd_fold_ok_c1_e7 : rnd_fold_ok_c0_e7;
  wire rnd_dec_high_e7 = rnd_rcarry_e7 ? rnd_high_e7[1] : rnd_high_e7[0];

  wire [RND_SHAMT_W-1:0] rnd_fold_sh_c0_e7 = {rnd_fold_lo_c0_e7[RND_SHAMT_W-3:0], 2'b00};
  wire [RND_SHAMT_W-1:0] rnd_fold_sh_c1_e7 = {rnd_fold_lo_c1_e7[RND_SHAMT_W-3:0], 2'b00};
  wire [RDQ_COEF_W-1:0] rnd_coef_fold_e7 = rnd_rcarry_e7 ? rnd_one_top_e7 << rnd_fold_sh_c1_e7 :
      rnd_r_e7 << rnd_fold_sh_c0_e7;
  wire rnd_dec_of_e7 = ~rnd_zero_r_e7 & rnd_dec_high_e7 & ~rnd_fold_ok_e7;

  // A zero result never carries, so its exponent needs no c1 copy. An exact
  // zero takes the preferred exponent instead. Both alt candidates are
  // registered and alt picks here, because alt is the latest E6 signal and
  // the clamp behind it was the worst path of E6.
  wire [RDQ_EXP_W-1:0] rnd_qz_sel_e7 = rnd_alt_e7 ? rnd_qz_e7[RDQ_EXP_W+:RDQ_EXP_W] :
      rnd_qz_e7[0+:RDQ_EXP_W];
  wire [RDQ_EXP_W-1:0] rnd_zero_exp_e7 = rnd_inexact_e7 ? rnd_qz_sel_e7 : rnd_pref_q_e7;
  wire [RDQ_EXP_W-1:0] rnd_dec_exp_e7 = rnd_zero_r_e7 ? rnd_zero_exp_e7 :
      (rnd_rcarry_e7 ? rnd_qnz_e7[RDQ_EXP_W+:RDQ_EXP_W] : rnd_qnz_e7[0+:RDQ_EXP_W]);
  wire [RDQ_COEF_W-1:0] rnd_dec_coef_e7 = (rnd_dec_high_e7 & ~rnd_zero_r_e7) ? rnd_coef_fold_e7 :
      rnd_coef_r_e7;
  wire [RDQ_COEF_W-1:0] rnd_dec_max_e7 = rnd_d128_e7 ? {RDQ_DIG34{4'd9}} : rnd_d32_e7 ?
      {{(RDQ_DIG34 - RDQ_DIG7) * 4{1'b0}}, {RDQ_DIG7{4'd9}}} :
      {{(RDQ_DIG34 - RDQ_DIG16) * 4{1'b0}}, {RDQ_DIG16{4'd9}}};

  // ---------------------------------------------------------------------------
  // Binary result
  // ---------------------------------------------------------------------------
  wire rnd_bin_high_e7 = rnd_rcarry_e7 ? rnd_bof_e7[1] : rnd_bof_e7[0];
  wire rnd_bin_of_e7 = ~rnd_use_norm_e7 & ~rnd_zero_r_e7 & rnd_bin_high_e7;
  // A carry leaves the top bit set, so the format select runs beside it
  wire rnd_bin_top_e7 = rnd_rcarry_e7 | (rnd_top_e7[RND_TOP_B64] & rnd_r_e7[RND_B64_SIG_W-1]) |
      (~rnd_top_e7[RND_TOP_B64] & rnd_r_e7[RDQ_BSIG_W-1]);
  wire rnd_bin_sub_e7 = ~rnd_bin_top_e7;
  wire [RDQ_EXP_W-1:0] rnd_bin_field_e7 = rnd_bin_sub_e7 ? {RDQ_EXP_W{1'b0}} :
      (rnd_rcarry_e7 ? rnd_exp_c1_e7 : rnd_exp_c0_e7);

  // Normalizer: one more bit when the anticipated count was one short
  wire rnd_norm_fix_e7 = ~rnd_tn_e7[RDQ_BSIG_W-1] & ~rnd_nlim_e7;
  wire [RDQ_BSIG_W-1:0] rnd_tn_fix_e7 = rnd_norm_fix_e7 ? {rnd_tn_e7[RDQ_BSIG_W-2:0], rnd_next_e7} :
      rnd_tn_e7;
  wire [RDQ_EXP_W-1:0] rnd_en_fix_e7 = rnd_exp_n_e7 - {{(RDQ_EXP_W - 1) {1'b0}}, rnd_norm_fix_e7};
  wire rnd_norm_zero_e7 = ~|rnd_tn_e7;
  wire [RDQ_EXP_W-1:0] rnd_norm_field_e7 = rnd_tn_fix_e7[RDQ_BSIG_W-1] ? rnd_en_fix_e7 :
      {RDQ_EXP_W{1'b0}};

  wire rnd_bin_tiny_e7 = rnd_tiny_cand_e7 & ~(rnd_bin_top_e7 & rnd_fine_reach_e7);

  // ---------------------------------------------------------------------------
  // Binary round to integral result
  // ---------------------------------------------------------------------------
  // The preferred exponent carries the exponent field of the frame top. A
  // carry out of the top leaves exactly the next power of two.
  localparam [RND_POS_W-1:0] RND_BIN_LOW_POS = RND_BIN_LOW[RND_POS_W-1:0];

  wire [RND_POS_W-1:0] rnd_rint_bit_e7 = rnd_rpos_e7 - RND_BIN_LOW_POS;
  wire [RND_INT_W-1:0] rnd_rint_at_e7 = {{(RND_INT_W - 1) {1'b0}}, rnd_clr_e7} << rnd_rint_bit_e7;
  wire [RND_INT_W-1:0] rnd_rint_v_e7 = rnd_rint_t_e7 & ~rnd_rint_at_e7;
  wire rnd_rint_carry_e7 = rnd_rint_v_e7[RND_INT_W-1];
  wire rnd_rint_zero_e7 = ~|rnd_rint_v_e7;
  wire [RDQ_BSIG_W-1:0] rnd_rint_sig_e7 = rnd_rint_carry_e7 ?
      {1'b1, {(RDQ_BSIG_W - 1) {1'b0}}} : rnd_rint_v_e7[RDQ_BSIG_W-1:0];
  wire [RDQ_EXP_W-1:0] rnd_rint_field_e7 = rnd_rint_zero_e7 ? {RDQ_EXP_W{1'b0}} :
      rnd_spec_exp_e7 + {{(RDQ_EXP_W - 1) {1'b0}}, rnd_rint_carry_e7};

  // ---------------------------------------------------------------------------
  // Result select
  // ---------------------------------------------------------------------------
  // A finite special result (an operand passed by MIN, MAX or a conversion)
  // carries its exponent field in the preferred exponent.
  wire rnd_spec_fin_e7 = (rnd_spec_class_e7 == RDQ_CL_ZERO) | (rnd_spec_class_e7 == RDQ_CL_NORM);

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
      rnd_sign_e7_out = rnd_spec_sign_e7;
      rnd_class_e7_out = rnd_spec_class_e7;
      rnd_coef_e7_out = rnd_spec_pay_e7;
      rnd_exp_e7_out   = rnd_spec_fin_e7 ? rnd_spec_exp_e7 :
          (rnd_out_dec_e7 ? {RDQ_EXP_W{1'b0}} : RND_B128_INF);
      rnd_flags_e7_out = rnd_spec_flags_e7;
    end else if (rnd_out_dec_e7) begin
      rnd_flags_e7_out[RDQ_FLAG_NX] = rnd_inexact_e7 | rnd_dec_of_e7;
      rnd_flags_e7_out[RDQ_FLAG_UF] = rnd_tiny_cand_e7 & rnd_inexact_e7;
      rnd_flags_e7_out[RDQ_FLAG_OF] = rnd_dec_of_e7;
      if (rnd_dec_of_e7) begin
        rnd_class_e7_out = rnd_of_inf_e7 ? RDQ_CL_INF : RDQ_CL_NORM;
        rnd_coef_e7_out  = rnd_of_inf_e7 ? {RDQ_COEF_W{1'b0}} : rnd_dec_max_e7;
        rnd_exp_e7_out   = rnd_of_inf_e7 ? {RDQ_EXP_W{1'b0}} : rnd_qmax_b_e7;
      end else begin
        rnd_class_e7_out = rnd_zero_r_e7 ? RDQ_CL_ZERO : RDQ_CL_NORM;
        rnd_coef_e7_out  = rnd_dec_coef_e7;
        rnd_exp_e7_out   = rnd_dec_exp_e7;
        if (rnd_exact_zero_e7) rnd_sign_e7_out = rnd_zero_sign_e7;
      end
    end else if (rnd_brint_e7) begin
      rnd_flags_e7_out[RDQ_FLAG_NX] = rnd_inexact_e7;
      rnd_class_e7_out = rnd_rint_zero_e7 ? RDQ_CL_ZERO : RDQ_CL_NORM;
      rnd_coef_e7_out = {{(RDQ_COEF_W - RDQ_BSIG_W) {1'b0}}, rnd_rint_sig_e7};
      rnd_exp_e7_out = rnd_rint_field_e7;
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
