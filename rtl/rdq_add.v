// ============================================================================
// rdq_add.v : compound adder with injection rounding, E4 and E5
// ============================================================================
module rdq_add (
    clk,
    rst_n,
    iss_valid_e4,
    iss_opcode_e4,
    iss_format_e4,
    iss_rm_e4,
    aln_x_e4,
    aln_y_e4,
    aln_sticky_e4,
    aln_sub_e4,
    aln_sign_e4,
    aln_exp_e4,
    aln_pref_e4,
    aln_rsh_e4,
    aln_spec_e4,
    aln_spec_class_e4,
    aln_spec_sign_e4,
    aln_spec_pay_e4,
    aln_spec_flags_e4,
    mul_valid_e4,
    mul_sum_e4,
    mul_carry_e4,
    mul_cin_e4,
    mul_sticky_e4,
    mul_sign_e4,
    mul_exp_e4,
    mul_pref_e4,
    mul_spec_e4,
    mul_spec_class_e4,
    mul_spec_sign_e4,
    mul_spec_pay_e4,
    mul_spec_flags_e4,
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
    add_chk_e8
);
  `include "rdq_defs.vh"
  `include "rdq_add.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire iss_valid_e4;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e4;
  input wire [RDQ_FMT_W-1:0] iss_format_e4;
  input wire [RDQ_RM_W-1:0] iss_rm_e4;

  input wire [RDQ_WIN_W-1:0] aln_x_e4;
  input wire [RDQ_WIN_W-1:0] aln_y_e4;
  input wire aln_sticky_e4;
  input wire aln_sub_e4;
  input wire aln_sign_e4;
  input wire [RDQ_EXP_W-1:0] aln_exp_e4;
  input wire [RDQ_EXP_W-1:0] aln_pref_e4;
  input wire [ADD_POS_W-1:0] aln_rsh_e4;
  input wire aln_spec_e4;
  input wire [ADD_CLS_W-1:0] aln_spec_class_e4;
  input wire aln_spec_sign_e4;
  input wire [RDQ_COEF_W-1:0] aln_spec_pay_e4;
  input wire [RDQ_FLAG_W-1:0] aln_spec_flags_e4;

  input wire mul_valid_e4;
  input wire [RDQ_WIN_W-1:0] mul_sum_e4;
  input wire [RDQ_WIN_W-1:0] mul_carry_e4;
  input wire mul_cin_e4;
  input wire mul_sticky_e4;
  input wire mul_sign_e4;
  input wire [RDQ_EXP_W-1:0] mul_exp_e4;
  input wire [RDQ_EXP_W-1:0] mul_pref_e4;
  input wire mul_spec_e4;
  input wire [ADD_CLS_W-1:0] mul_spec_class_e4;
  input wire mul_spec_sign_e4;
  input wire [RDQ_COEF_W-1:0] mul_spec_pay_e4;
  input wire [RDQ_FLAG_W-1:0] mul_spec_flags_e4;

  output wire [RDQ_WIN_W-1:0] add_h0_e6;
  output wire [RDQ_WIN_W-1:0] add_h1_e6;
  output wire [RDQ_WIN_W-1:0] add_hc_e6;
  output wire add_cout_e6;
  output wire add_cout1_e6;
  output wire add_cin_e6;
  output wire [ADD_MODE_W-1:0] add_mode_e6;
  output wire add_cextra_e6;
  output wire add_sub_e6;
  output wire add_near_e6;
  output wire [ADD_POS_W-1:0] add_rpos_e6;
  output wire add_lmin_e6;
  output wire [ADD_POS_W-1:0] add_nsh_e6;
  output wire [ADD_CNT_W-1:0] add_ncnt_e6;
  output wire add_nlim_e6;
  output wire add_sticky_e6;
  output wire add_sign_e6;
  output wire [RDQ_EXP_W-1:0] add_exp_e6;
  output wire [RDQ_EXP_W-1:0] add_pref_e6;
  output wire add_spec_e6;
  output wire [ADD_CLS_W-1:0] add_spec_class_e6;
  output wire add_spec_sign_e6;
  output wire [RDQ_COEF_W-1:0] add_spec_pay_e6;
  output wire [RDQ_FLAG_W-1:0] add_spec_flags_e6;

  output wire add_chk_e8;

  // ===========================================================================
  // E4
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Group generate and propagate
  // ---------------------------------------------------------------------------
  wire [RDQ_WIN_DIG-1:0] add_grp_gen_e4;
  wire [RDQ_WIN_DIG-1:0] add_grp_prop_e4;
  wire add_dec_e4;
  wire [RDQ_WIN_W-1:0] add_xi_e4;
  wire [RDQ_WIN_W-1:0] add_ys_e4;

  // ---------------------------------------------------------------------------
  // E4 to E5 bundle
  // ---------------------------------------------------------------------------
  wire [RDQ_WIN_W-1:0] add_prop_e5;
  wire [RDQ_WIN_DIG*(ADD_DIG_BITS-1)-1:0] add_gen_e5;
  wire [RDQ_WIN_W-1:0] add_lza_e5;
  wire add_dec_e5;
  wire add_cin_e5;
  wire [ADD_MODE_W-1:0] add_mode_e5;
  wire add_cextra_e5;
  wire add_sub_e5;
  wire add_near_e5;
  wire [ADD_POS_W-1:0] add_rpos_e5;
  wire add_lmin_e5;
  wire add_sticky_e5;
  wire add_sign_e5;
  wire [RDQ_EXP_W-1:0] add_exp_e5;
  wire [RDQ_EXP_W-1:0] add_pref_e5;
  wire add_spec_e5;
  wire [ADD_CLS_W-1:0] add_spec_class_e5;
  wire add_spec_sign_e5;
  wire [RDQ_COEF_W-1:0] add_spec_pay_e5;
  wire [RDQ_FLAG_W-1:0] add_spec_flags_e5;

  rdq_add_e4 u_e4 (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_valid_e4     (iss_valid_e4),
      .iss_opcode_e4    (iss_opcode_e4),
      .iss_format_e4    (iss_format_e4),
      .iss_rm_e4        (iss_rm_e4),
      .aln_x_e4         (aln_x_e4),
      .aln_y_e4         (aln_y_e4),
      .aln_sticky_e4    (aln_sticky_e4),
      .aln_sub_e4       (aln_sub_e4),
      .aln_sign_e4      (aln_sign_e4),
      .aln_exp_e4       (aln_exp_e4),
      .aln_pref_e4      (aln_pref_e4),
      .aln_rsh_e4       (aln_rsh_e4),
      .aln_spec_e4      (aln_spec_e4),
      .aln_spec_class_e4(aln_spec_class_e4),
      .aln_spec_sign_e4 (aln_spec_sign_e4),
      .aln_spec_pay_e4  (aln_spec_pay_e4),
      .aln_spec_flags_e4(aln_spec_flags_e4),
      .mul_valid_e4     (mul_valid_e4),
      .mul_sum_e4       (mul_sum_e4),
      .mul_carry_e4     (mul_carry_e4),
      .mul_cin_e4       (mul_cin_e4),
      .mul_sticky_e4    (mul_sticky_e4),
      .mul_sign_e4      (mul_sign_e4),
      .mul_exp_e4       (mul_exp_e4),
      .mul_pref_e4      (mul_pref_e4),
      .mul_spec_e4      (mul_spec_e4),
      .mul_spec_class_e4(mul_spec_class_e4),
      .mul_spec_sign_e4 (mul_spec_sign_e4),
      .mul_spec_pay_e4  (mul_spec_pay_e4),
      .mul_spec_flags_e4(mul_spec_flags_e4),
      .add_grp_gen_e4   (add_grp_gen_e4),
      .add_grp_prop_e4  (add_grp_prop_e4),
      .add_dec_e4       (add_dec_e4),
      .add_xi_e4        (add_xi_e4),
      .add_ys_e4        (add_ys_e4),
      .add_prop_e5      (add_prop_e5),
      .add_gen_e5       (add_gen_e5),
      .add_lza_e5       (add_lza_e5),
      .add_dec_e5       (add_dec_e5),
      .add_cin_e5       (add_cin_e5),
      .add_mode_e5      (add_mode_e5),
      .add_cextra_e5    (add_cextra_e5),
      .add_sub_e5       (add_sub_e5),
      .add_near_e5      (add_near_e5),
      .add_rpos_e5      (add_rpos_e5),
      .add_lmin_e5      (add_lmin_e5),
      .add_sticky_e5    (add_sticky_e5),
      .add_sign_e5      (add_sign_e5),
      .add_exp_e5       (add_exp_e5),
      .add_pref_e5      (add_pref_e5),
      .add_spec_e5      (add_spec_e5),
      .add_spec_class_e5(add_spec_class_e5),
      .add_spec_sign_e5 (add_spec_sign_e5),
      .add_spec_pay_e5  (add_spec_pay_e5),
      .add_spec_flags_e5(add_spec_flags_e5)
  );

  // ---------------------------------------------------------------------------
  // Carry tree, levels 1 and 2 in E4 and 3 to 6 in E5
  // ---------------------------------------------------------------------------
  wire [RDQ_WIN_DIG-1:0] add_carry0_e5;
  wire [RDQ_WIN_DIG-1:0] add_carry1_e5;
  wire add_cout0_e5;
  wire add_cout1_e5;

  rdq_pfx #(
      .GROUPS(RDQ_WIN_DIG),
      .LEVELS(6),
      .SPLIT (2)
  ) u_pfx (
      .clk       (clk),
      .grp_gen   (add_grp_gen_e4),
      .grp_prop  (add_grp_prop_e4),
      .pfx_carry0(add_carry0_e5),
      .pfx_carry1(add_carry1_e5),
      .pfx_cout0 (add_cout0_e5),
      .pfx_cout1 (add_cout1_e5)
  );

  // ===========================================================================
  // E5
  // ===========================================================================

  rdq_add_e5 u_e5 (
      .clk              (clk),
      .rst_n            (rst_n),
      .add_carry0_e5    (add_carry0_e5),
      .add_carry1_e5    (add_carry1_e5),
      .add_cout0_e5     (add_cout0_e5),
      .add_cout1_e5     (add_cout1_e5),
      .add_prop_e5      (add_prop_e5),
      .add_gen_e5       (add_gen_e5),
      .add_lza_e5       (add_lza_e5),
      .add_dec_e5       (add_dec_e5),
      .add_cin_e5       (add_cin_e5),
      .add_mode_e5      (add_mode_e5),
      .add_cextra_e5    (add_cextra_e5),
      .add_sub_e5       (add_sub_e5),
      .add_near_e5      (add_near_e5),
      .add_rpos_e5      (add_rpos_e5),
      .add_lmin_e5      (add_lmin_e5),
      .add_sticky_e5    (add_sticky_e5),
      .add_sign_e5      (add_sign_e5),
      .add_exp_e5       (add_exp_e5),
      .add_pref_e5      (add_pref_e5),
      .add_spec_e5      (add_spec_e5),
      .add_spec_class_e5(add_spec_class_e5),
      .add_spec_sign_e5 (add_spec_sign_e5),
      .add_spec_pay_e5  (add_spec_pay_e5),
      .add_spec_flags_e5(add_spec_flags_e5),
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
      .add_spec_flags_e6(add_spec_flags_e6)
  );

  // ===========================================================================
  // Residue check, E4 to E8
  // ===========================================================================
  rdq_add_res u_res (
      .clk            (clk),
      .rst_n          (rst_n),
      .iss_valid_e4   (iss_valid_e4),
      .iss_opcode_e4  (iss_opcode_e4),
      .mul_valid_e4   (mul_valid_e4),
      .aln_spec_e4    (aln_spec_e4),
      .mul_spec_e4    (mul_spec_e4),
      .add_dec_e4     (add_dec_e4),
      .add_xi_e4      (add_xi_e4),
      .add_ys_e4      (add_ys_e4),
      .add_grp_gen_e4 (add_grp_gen_e4),
      .add_grp_prop_e4(add_grp_prop_e4),
      .add_carry0_e5  (add_carry0_e5),
      .add_carry1_e5  (add_carry1_e5),
      .add_cout0_e5   (add_cout0_e5),
      .add_cout1_e5   (add_cout1_e5),
      .add_dec_e5     (add_dec_e5),
      .add_h0_e6      (add_h0_e6),
      .add_h1_e6      (add_h1_e6),
      .add_hc_e6      (add_hc_e6),
      .add_cout_e6    (add_cout_e6),
      .add_cout1_e6   (add_cout1_e6),
      .add_chk_e8     (add_chk_e8)
  );

endmodule
