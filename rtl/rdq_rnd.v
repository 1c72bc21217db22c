// ============================================================================
// rdq_rnd.v : rounder and normalizer select, E6 and E7
// ============================================================================
module rdq_rnd (
    clk,
    rst_n,
    iss_opcode_e6,
    iss_format_e6,
    iss_rm_e6,
    iss_opcode_e7,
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
  `include "rdq_rnd.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [RDQ_OPC_W-1:0] iss_opcode_e6;
  input wire [RDQ_FMT_W-1:0] iss_format_e6;
  input wire [RDQ_RM_W-1:0] iss_rm_e6;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e7;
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

  output wire rnd_sign_e8;
  output wire [RND_CLS_W-1:0] rnd_class_e8;
  output wire [RDQ_COEF_W-1:0] rnd_coef_e8;
  output wire [RDQ_EXP_W-1:0] rnd_exp_e8;
  output wire [RDQ_FLAG_W-1:0] rnd_flags_e8;

  // ===========================================================================
  // E6
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // E6 to E7 bundle
  // ---------------------------------------------------------------------------
  wire [RDQ_COEF_W-1:0] rnd_t_e7;
  wire [RDQ_BSIG_W-1:0] rnd_tn_e7;
  wire rnd_next_e7;
  wire [RDQ_EXP_W-1:0] rnd_exp_c0_e7;
  wire [RDQ_EXP_W-1:0] rnd_exp_c1_e7;
  wire [1:0] rnd_high_e7;
  wire [1:0] rnd_fold_hz_e7;
  wire [2*RND_CNT_W-1:0] rnd_fold_lo_e7;
  wire [2*RDQ_EXP_W-1:0] rnd_qnz_e7;
  wire [2*RDQ_EXP_W-1:0] rnd_qz_e7;
  wire rnd_alt_e7;
  wire [1:0] rnd_bof_e7;
  wire [RDQ_EXP_W-1:0] rnd_pref_q_e7;
  wire [RDQ_EXP_W-1:0] rnd_exp_n_e7;
  wire [RDQ_COEF_W-1:0] rnd_spec_pay_e7;
  wire [RDQ_EXP_W-1:0] rnd_spec_exp_e7;
  wire [RND_INT_W-1:0] rnd_rint_t_e7;
  wire [RND_POS_W-1:0] rnd_rpos_e7;
  wire rnd_brint_e7;
  wire rnd_dec_e7;
  wire rnd_d128_e7;
  wire rnd_d32_e7;
  wire [RND_TOPS-1:0] rnd_top_e7;
  wire rnd_inc_e7;
  wire rnd_clr_e7;
  wire rnd_inexact_e7;
  wire rnd_use_norm_e7;
  wire rnd_nlim_e7;
  wire rnd_sign_e7;
  wire rnd_sub_e7;
  wire rnd_tiny_cand_e7;
  wire rnd_fine_reach_e7;
  wire rnd_spec_e7;
  wire [RND_CLS_W-1:0] rnd_spec_class_e7;
  wire rnd_spec_sign_e7;
  wire [RDQ_FLAG_W-1:0] rnd_spec_flags_e7;

  rdq_rnd_e6 u_e6 (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_opcode_e6    (iss_opcode_e6),
      .iss_format_e6    (iss_format_e6),
      .iss_rm_e6        (iss_rm_e6),
      .add_h0_e6        (add_h0_e6),
      .add_h1_e6        (add_h1_e6),
      .add_hc_e6        (add_hc_e6),
      .add_cout_e6      (add_cout_e6),
      .add_cout1_e6     (add_cout1_e6),
      .add_cin_e6       (add_cin_e6),
      .add_mode_e6      (add_mode_e6),
      .add_cextra_e6    (add_cextra_e6),
      .add_sub_e6       (add_sub_e6),
      .add_near_e6      (add_near_e6),
      .add_rpos_e6      (add_rpos_e6),
      .add_lmin_e6      (add_lmin_e6),
      .add_nsh_e6       (add_nsh_e6),
      .add_ncnt_e6      (add_ncnt_e6),
      .add_nlim_e6      (add_nlim_e6),
      .add_sticky_e6    (add_sticky_e6),
      .add_sign_e6      (add_sign_e6),
      .add_exp_e6       (add_exp_e6),
      .add_pref_e6      (add_pref_e6),
      .add_spec_e6      (add_spec_e6),
      .add_spec_class_e6(add_spec_class_e6),
      .add_spec_sign_e6 (add_spec_sign_e6),
      .add_spec_pay_e6  (add_spec_pay_e6),
      .add_spec_flags_e6(add_spec_flags_e6),
      .rnd_t_e7         (rnd_t_e7),
      .rnd_tn_e7        (rnd_tn_e7),
      .rnd_next_e7      (rnd_next_e7),
      .rnd_exp_c0_e7    (rnd_exp_c0_e7),
      .rnd_exp_c1_e7    (rnd_exp_c1_e7),
      .rnd_high_e7      (rnd_high_e7),
      .rnd_fold_hz_e7   (rnd_fold_hz_e7),
      .rnd_fold_lo_e7   (rnd_fold_lo_e7),
      .rnd_qnz_e7       (rnd_qnz_e7),
      .rnd_qz_e7        (rnd_qz_e7),
      .rnd_alt_e7       (rnd_alt_e7),
      .rnd_bof_e7       (rnd_bof_e7),
      .rnd_pref_q_e7    (rnd_pref_q_e7),
      .rnd_exp_n_e7     (rnd_exp_n_e7),
      .rnd_spec_pay_e7  (rnd_spec_pay_e7),
      .rnd_spec_exp_e7  (rnd_spec_exp_e7),
      .rnd_rint_t_e7    (rnd_rint_t_e7),
      .rnd_rpos_e7      (rnd_rpos_e7),
      .rnd_brint_e7     (rnd_brint_e7),
      .rnd_dec_e7       (rnd_dec_e7),
      .rnd_d128_e7      (rnd_d128_e7),
      .rnd_d32_e7       (rnd_d32_e7),
      .rnd_top_e7       (rnd_top_e7),
      .rnd_inc_e7       (rnd_inc_e7),
      .rnd_clr_e7       (rnd_clr_e7),
      .rnd_inexact_e7   (rnd_inexact_e7),
      .rnd_use_norm_e7  (rnd_use_norm_e7),
      .rnd_nlim_e7      (rnd_nlim_e7),
      .rnd_sign_e7      (rnd_sign_e7),
      .rnd_sub_e7       (rnd_sub_e7),
      .rnd_tiny_cand_e7 (rnd_tiny_cand_e7),
      .rnd_fine_reach_e7(rnd_fine_reach_e7),
      .rnd_spec_e7      (rnd_spec_e7),
      .rnd_spec_class_e7(rnd_spec_class_e7),
      .rnd_spec_sign_e7 (rnd_spec_sign_e7),
      .rnd_spec_flags_e7(rnd_spec_flags_e7)
  );

  // ===========================================================================
  // E7
  // ===========================================================================

  rdq_rnd_e7 u_e7 (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_opcode_e7    (iss_opcode_e7),
      .iss_format_e7    (iss_format_e7),
      .iss_rm_e7        (iss_rm_e7),
      .rnd_t_e7         (rnd_t_e7),
      .rnd_tn_e7        (rnd_tn_e7),
      .rnd_next_e7      (rnd_next_e7),
      .rnd_exp_c0_e7    (rnd_exp_c0_e7),
      .rnd_exp_c1_e7    (rnd_exp_c1_e7),
      .rnd_high_e7      (rnd_high_e7),
      .rnd_fold_hz_e7   (rnd_fold_hz_e7),
      .rnd_fold_lo_e7   (rnd_fold_lo_e7),
      .rnd_qnz_e7       (rnd_qnz_e7),
      .rnd_qz_e7        (rnd_qz_e7),
      .rnd_alt_e7       (rnd_alt_e7),
      .rnd_bof_e7       (rnd_bof_e7),
      .rnd_pref_q_e7    (rnd_pref_q_e7),
      .rnd_exp_n_e7     (rnd_exp_n_e7),
      .rnd_spec_pay_e7  (rnd_spec_pay_e7),
      .rnd_spec_exp_e7  (rnd_spec_exp_e7),
      .rnd_rint_t_e7    (rnd_rint_t_e7),
      .rnd_rpos_e7      (rnd_rpos_e7),
      .rnd_brint_e7     (rnd_brint_e7),
      .rnd_dec_e7       (rnd_dec_e7),
      .rnd_d128_e7      (rnd_d128_e7),
      .rnd_d32_e7       (rnd_d32_e7),
      .rnd_top_e7       (rnd_top_e7),
      .rnd_inc_e7       (rnd_inc_e7),
      .rnd_clr_e7       (rnd_clr_e7),
      .rnd_inexact_e7   (rnd_inexact_e7),
      .rnd_use_norm_e7  (rnd_use_norm_e7),
      .rnd_nlim_e7      (rnd_nlim_e7),
      .rnd_sign_e7      (rnd_sign_e7),
      .rnd_sub_e7       (rnd_sub_e7),
      .rnd_tiny_cand_e7 (rnd_tiny_cand_e7),
      .rnd_fine_reach_e7(rnd_fine_reach_e7),
      .rnd_spec_e7      (rnd_spec_e7),
      .rnd_spec_class_e7(rnd_spec_class_e7),
      .rnd_spec_sign_e7 (rnd_spec_sign_e7),
      .rnd_spec_flags_e7(rnd_spec_flags_e7),
      .rnd_sign_e8      (rnd_sign_e8),
      .rnd_class_e8     (rnd_class_e8),
      .rnd_coef_e8      (rnd_coef_e8),
      .rnd_exp_e8       (rnd_exp_e8),
      .rnd_flags_e8     (rnd_flags_e8)
  );

endmodule
