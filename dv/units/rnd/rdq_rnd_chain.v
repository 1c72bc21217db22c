// ============================================================================
// rdq_rnd_chain.v : adder and rounder chain for the unit testbench
// ============================================================================
module rdq_rnd_chain (
    clk,
    rst_n,
    iss_valid_e4,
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
    rnd_sign_e8,
    rnd_class_e8,
    rnd_coef_e8,
    rnd_exp_e8,
    rnd_flags_e8
);
  `include "rdq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire iss_valid_e4;
  input wire [RDQ_FMT_W-1:0] iss_format_e4;
  input wire [RDQ_RM_W-1:0] iss_rm_e4;
  input wire [RDQ_WIN_W-1:0] aln_x_e4;
  input wire [RDQ_WIN_W-1:0] aln_y_e4;
  input wire aln_sticky_e4;
  input wire aln_sub_e4;
  input wire aln_sign_e4;
  input wire [RDQ_EXP_W-1:0] aln_exp_e4;
  input wire [RDQ_EXP_W-1:0] aln_pref_e4;
  input wire [7:0] aln_rsh_e4;
  input wire aln_spec_e4;
  input wire [2:0] aln_spec_class_e4;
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
  output wire rnd_sign_e8;
  output wire [2:0] rnd_class_e8;
  output wire [RDQ_COEF_W-1:0] rnd_coef_e8;
  output wire [RDQ_EXP_W-1:0] rnd_exp_e8;
  output wire [RDQ_FLAG_W-1:0] rnd_flags_e8;

  // ---------------------------------------------------------------------------
  // Control line, as the issue unit keeps it
  // ---------------------------------------------------------------------------
  reg [RDQ_FMT_W-1:0] chain_format_e5;
  reg [RDQ_FMT_W-1:0] chain_format_e6;
  reg [RDQ_FMT_W-1:0] chain_format_e7;
  reg [ RDQ_RM_W-1:0] chain_rm_e5;
  reg [ RDQ_RM_W-1:0] chain_rm_e6;
  reg [ RDQ_RM_W-1:0] chain_rm_e7;

  always @(posedge clk) begin
    chain_format_e5 <= iss_format_e4;
    chain_format_e6 <= chain_format_e5;
    chain_format_e7 <= chain_format_e6;
    chain_rm_e5     <= iss_rm_e4;
    chain_rm_e6     <= chain_rm_e5;
    chain_rm_e7     <= chain_rm_e6;
  end

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  wire [RDQ_WIN_W-1:0] add_h0_e6;
  wire [RDQ_WIN_W-1:0] add_h1_e6;
  wire [RDQ_WIN_W-1:0] add_hc_e6;
  wire add_cout_e6;
  wire add_cout1_e6;
  wire add_cin_e6;
  wire [1:0] add_mode_e6;
  wire add_cextra_e6;
  wire add_sub_e6;
  wire add_near_e6;
  wire [7:0] add_rpos_e6;
  wire add_lmin_e6;
  wire [7:0] add_nsh_e6;
  wire [7:0] add_ncnt_e6;
  wire add_nlim_e6;
  wire add_sticky_e6;
  wire add_sign_e6;
  wire [RDQ_EXP_W-1:0] add_exp_e6;
  wire [RDQ_EXP_W-1:0] add_pref_e6;
  wire add_spec_e6;
  wire [2:0] add_spec_class_e6;
  wire add_spec_sign_e6;
  wire [RDQ_COEF_W-1:0] add_spec_pay_e6;
  wire [RDQ_FLAG_W-1:0] add_spec_flags_e6;

  rdq_add u_add (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_valid_e4     (iss_valid_e4),
      .iss_opcode_e4    (RDQ_OP_ADD),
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
      .mul_spec_e4      (1'b0),
      .mul_spec_class_e4(3'd0),
      .mul_spec_sign_e4 (1'b0),
      .mul_spec_pay_e4  ({RDQ_COEF_W{1'b0}}),
      .mul_spec_flags_e4({RDQ_FLAG_W{1'b0}}),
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

  rdq_rnd u_rnd (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_opcode_e6    (RDQ_OP_ADD),
      .iss_format_e6    (chain_format_e6),
      .iss_rm_e6        (chain_rm_e6),
      .iss_opcode_e7    (RDQ_OP_ADD),
      .iss_format_e7    (chain_format_e7),
      .iss_rm_e7        (chain_rm_e7),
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
      .rnd_sign_e8      (rnd_sign_e8),
      .rnd_class_e8     (rnd_class_e8),
      .rnd_coef_e8      (rnd_coef_e8),
      .rnd_exp_e8       (rnd_exp_e8),
      .rnd_flags_e8     (rnd_flags_e8)
  );

endmodule
