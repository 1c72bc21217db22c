// ============================================================================
// rdq_ddiv_chain.v : unpack, decimal divide and pipeline for the testbench
// ============================================================================
module rdq_ddiv_chain (
    clk,
    rst_n,
    iss_valid_e1,
    iss_opcode_e1,
    iss_format_e1,
    iss_rm_e1,
    data0_e1,
    data1_e1,
    iss_div_cancel,
    ddiv_valid_e4,
    ddiv_chk_e6,
    chain_valid_e8,
    pak_data_e8,
    pak_flags_e8
);
  `include "rdq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire iss_valid_e1;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e1;
  input wire [RDQ_FMT_W-1:0] iss_format_e1;
  input wire [RDQ_RM_W-1:0] iss_rm_e1;
  input wire [RDQ_DATA_W-1:0] data0_e1;
  input wire [RDQ_DATA_W-1:0] data1_e1;
  input wire iss_div_cancel;
  output wire ddiv_valid_e4;
  output wire ddiv_chk_e6;
  output wire chain_valid_e8;
  output wire [RDQ_DATA_W-1:0] pak_data_e8;
  output wire [RDQ_FLAG_W-1:0] pak_flags_e8;

  // ---------------------------------------------------------------------------
  // Control line, as the issue unit keeps it
  // ---------------------------------------------------------------------------
  reg chain_valid_e2;
  reg [RDQ_OPC_W-1:0] chain_opcode_e2;
  reg [RDQ_FMT_W-1:0] chain_format_e2;
  reg [RDQ_RM_W-1:0] chain_rm_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chain_valid_e2 <= 1'b0;
    else chain_valid_e2 <= iss_valid_e1;
  end

  always @(posedge clk) begin
    chain_opcode_e2 <= iss_opcode_e1;
    chain_format_e2 <= iss_format_e1;
    chain_rm_e2     <= iss_rm_e1;
  end

  // The divide or square root keeps its format and attribute until it comes
  // back at E4
  reg [RDQ_FMT_W-1:0] chain_div_format;
  reg [RDQ_RM_W-1:0] chain_div_rm;

  wire chain_engine_e2 = (chain_opcode_e2 == RDQ_OP_DIV) | (chain_opcode_e2 == RDQ_OP_SQRT);

  always @(posedge clk) begin
    if (chain_valid_e2 & chain_engine_e2) begin
      chain_div_format <= chain_format_e2;
      chain_div_rm     <= chain_rm_e2;
    end
  end

  wire [RDQ_FMT_W-1:0] chain_format_e4 = ddiv_valid_e4 ? chain_div_format : RDQ_FMT_D128;
  wire [RDQ_RM_W-1:0] chain_rm_e4 = ddiv_valid_e4 ? chain_div_rm : RDQ_RM_RNE;

  reg [3:0] chain_valid_pipe;
  reg [RDQ_FMT_W-1:0] chain_format_e5;
  reg [RDQ_FMT_W-1:0] chain_format_e6;
  reg [RDQ_FMT_W-1:0] chain_format_e7;
  reg [RDQ_FMT_W-1:0] chain_format_e8;
  reg [RDQ_RM_W-1:0] chain_rm_e5;
  reg [RDQ_RM_W-1:0] chain_rm_e6;
  reg [RDQ_RM_W-1:0] chain_rm_e7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) chain_valid_pipe <= 4'd0;
    else chain_valid_pipe <= {chain_valid_pipe[2:0], ddiv_valid_e4};
  end

  always @(posedge clk) begin
    chain_format_e5 <= chain_format_e4;
    chain_format_e6 <= chain_format_e5;
    chain_format_e7 <= chain_format_e6;
    chain_format_e8 <= chain_format_e7;
    chain_rm_e5     <= chain_rm_e4;
    chain_rm_e6     <= chain_rm_e5;
    chain_rm_e7     <= chain_rm_e6;
  end

  assign chain_valid_e8 = chain_valid_pipe[3];

  // ---------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------
  wire unp0_sign_e2;
  wire [2:0] unp0_class_e2;
  wire [RDQ_COEF_W-1:0] unp0_coef_e2;
  wire [RDQ_EXP_W-1:0] unp0_exp_e2;
  wire [RDQ_LZC_W-1:0] unp0_lzc_e2;
  wire [RDQ_BSIG_W-1:0] unp0_nsig_e2;
  wire [RDQ_EXP_W-1:0] unp0_nexp_e2;
  wire unp1_sign_e2;
  wire [2:0] unp1_class_e2;
  wire [RDQ_COEF_W-1:0] unp1_coef_e2;
  wire [RDQ_EXP_W-1:0] unp1_exp_e2;
  wire [RDQ_LZC_W-1:0] unp1_lzc_e2;
  wire [RDQ_BSIG_W-1:0] unp1_nsig_e2;
  wire [RDQ_EXP_W-1:0] unp1_nexp_e2;

  rdq_unp u_unp0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .format_e1(iss_format_e1),
      .data_e1  (data0_e1),
      .sign_e2  (unp0_sign_e2),
      .class_e2 (unp0_class_e2),
      .coef_e2  (unp0_coef_e2),
      .exp_e2   (unp0_exp_e2),
      .lzc_e2   (unp0_lzc_e2),
      .nsig_e2  (unp0_nsig_e2),
      .nexp_e2  (unp0_nexp_e2)
  );

  rdq_unp u_unp1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .format_e1(iss_format_e1),
      .data_e1  (data1_e1),
      .sign_e2  (unp1_sign_e2),
      .class_e2 (unp1_class_e2),
      .coef_e2  (unp1_coef_e2),
      .exp_e2   (unp1_exp_e2),
      .lzc_e2   (unp1_lzc_e2),
      .nsig_e2  (unp1_nsig_e2),
      .nexp_e2  (unp1_nexp_e2)
  );

  wire [RDQ_WIN_W-1:0] ddiv_sum_e4;
  wire [RDQ_WIN_W-1:0] ddiv_carry_e4;
  wire ddiv_cin_e4;
  wire ddiv_sticky_e4;
  wire ddiv_sign_e4;
  wire [RDQ_EXP_W-1:0] ddiv_exp_e4;
  wire [RDQ_EXP_W-1:0] ddiv_pref_e4;
  wire ddiv_spec_e4;
  wire [2:0] ddiv_spec_class_e4;
  wire ddiv_spec_sign_e4;
  wire [RDQ_COEF_W-1:0] ddiv_spec_pay_e4;
  wire [RDQ_FLAG_W-1:0] ddiv_spec_flags_e4;

  rdq_ddiv u_ddiv (
      .clk               (clk),
      .rst_n             (rst_n),
      .iss_valid_e2      (chain_valid_e2),
      .iss_opcode_e2     (chain_opcode_e2),
      .iss_format_e2     (chain_format_e2),
      .iss_rm_e2         (chain_rm_e2),
      .unp0_sign_e2      (unp0_sign_e2),
      .unp0_class_e2     (unp0_class_e2),
      .unp0_coef_e2      (unp0_coef_e2),
      .unp0_exp_e2       (unp0_exp_e2),
      .unp0_lzc_e2       (unp0_lzc_e2),
      .unp1_sign_e2      (unp1_sign_e2),
      .unp1_class_e2     (unp1_class_e2),
      .unp1_coef_e2      (unp1_coef_e2),
      .unp1_exp_e2       (unp1_exp_e2),
      .unp1_lzc_e2       (unp1_lzc_e2),
      .iss_div_cancel    (iss_div_cancel),
      .ddiv_valid_e4     (ddiv_valid_e4),
      .ddiv_sum_e4       (ddiv_sum_e4),
      .ddiv_carry_e4     (ddiv_carry_e4),
      .ddiv_cin_e4       (ddiv_cin_e4),
      .ddiv_sticky_e4    (ddiv_sticky_e4),
      .ddiv_sign_e4      (ddiv_sign_e4),
      .ddiv_exp_e4       (ddiv_exp_e4),
      .ddiv_pref_e4      (ddiv_pref_e4),
      .ddiv_spec_e4      (ddiv_spec_e4),
      .ddiv_spec_class_e4(ddiv_spec_class_e4),
      .ddiv_spec_sign_e4 (ddiv_spec_sign_e4),
      .ddiv_spec_pay_e4  (ddiv_spec_pay_e4),
      .ddiv_spec_flags_e4(ddiv_spec_flags_e4),
      .ddiv_chk_e6       (ddiv_chk_e6)
  );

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
      .clk               (clk),
      .rst_n             (rst_n),
      .iss_valid_e4      (ddiv_valid_e4),
      .iss_opcode_e4     (RDQ_OP_DIV),
      .iss_format_e4     (chain_format_e4),
      .iss_rm_e4         (chain_rm_e4),
      .aln_x_e4          ({RDQ_WIN_W{1'b0}}),
      .aln_y_e4          ({RDQ_WIN_W{1'b0}}),
      .aln_sticky_e4     (1'b0),
      .aln_sub_e4        (1'b0),
      .aln_sign_e4       (1'b0),
      .aln_exp_e4        ({RDQ_EXP_W{1'b0}}),
      .aln_pref_e4       ({RDQ_EXP_W{1'b0}}),
      .aln_rsh_e4        (8'd0),
      .aln_spec_e4       (1'b0),
      .aln_spec_class_e4 (3'd0),
      .aln_spec_sign_e4  (1'b0),
      .aln_spec_pay_e4   ({RDQ_COEF_W{1'b0}}),
      .aln_spec_flags_e4 ({RDQ_FLAG_W{1'b0}}),
      .mul_valid_e4      (ddiv_valid_e4),
      .mul_sum_e4        (ddiv_sum_e4),
      .mul_carry_e4      (ddiv_carry_e4),
      .mul_cin_e4        (ddiv_cin_e4),
      .mul_sticky_e4     (ddiv_sticky_e4),
      .mul_sign_e4       (ddiv_sign_e4),
      .mul_exp_e4        (ddiv_exp_e4),
      .mul_pref_e4       (ddiv_pref_e4),
      .mul_spec_e4       (ddiv_spec_e4),
      .mul_spec_class_e4 (ddiv_spec_class_e4),
      .mul_spec_sign_e4  (ddiv_spec_sign_e4),
      .mul_spec_pay_e4   (ddiv_spec_pay_e4),
      .mul_spec_flags_e4 (ddiv_spec_flags_e4),
      .add_h0_e6         (add_h0_e6),
      .add_h1_e6         (add_h1_e6),
      .add_hc_e6         (add_hc_e6),
      .add_cout_e6       (add_cout_e6),
      .add_cout1_e6      (add_cout1_e6),
      .add_cin_e6        (add_cin_e6),
      .add_mode_e6       (add_mode_e6),
      .add_cextra_e6     (add_cextra_e6),
      .add_sub_e6        (add_sub_e6),
      .add_near_e6       (add_near_e6),
      .add_rpos_e6       (add_rpos_e6),
      .add_lmin_e6       (add_lmin_e6),
      .add_nsh_e6        (add_nsh_e6),
      .add_ncnt_e6       (add_ncnt_e6),
      .add_nlim_e6       (add_nlim_e6),
      .add_sticky_e6     (add_sticky_e6),
      .add_sign_e6       (add_sign_e6),
      .add_exp_e6        (add_exp_e6),
      .add_pref_e6       (add_pref_e6),
      .add_spec_e6       (add_spec_e6),
      .add_spec_class_e6 (add_spec_class_e6),
      .add_spec_sign_e6  (add_spec_sign_e6),
      .add_spec_pay_e6   (add_spec_pay_e6),
      .add_spec_flags_e6 (add_spec_flags_e6)
  );

  wire rnd_sign_e8;
  wire [2:0] rnd_class_e8;
  wire [RDQ_COEF_W-1:0] rnd_coef_e8;
  wire [RDQ_EXP_W-1:0] rnd_exp_e8;
  wire [RDQ_FLAG_W-1:0] rnd_flags_e8;

  rdq_rnd u_rnd (
      .clk               (clk),
      .rst_n             (rst_n),
      .iss_opcode_e6     (RDQ_OP_DIV),
      .iss_format_e6     (chain_format_e6),
      .iss_rm_e6         (chain_rm_e6),
      .iss_opcode_e7     (RDQ_OP_DIV),
      .iss_format_e7     (chain_format_e7),
      .iss_rm_e7         (chain_rm_e7),
      .add_h0_e6         (add_h0_e6),
      .add_h1_e6         (add_h1_e6),
      .add_hc_e6         (add_hc_e6),
      .add_cout_e6       (add_cout_e6),
      .add_cout1_e6      (add_cout1_e6),
      .add_cin_e6        (add_cin_e6),
      .add_mode_e6       (add_mode_e6),
      .add_cextra_e6     (add_cextra_e6),
      .add_sub_e6        (add_sub_e6),
      .add_near_e6       (add_near_e6),
      .add_rpos_e6       (add_rpos_e6),
      .add_lmin_e6       (add_lmin_e6),
      .add_nsh_e6        (add_nsh_e6),
      .add_ncnt_e6       (add_ncnt_e6),
      .add_nlim_e6       (add_nlim_e6),
      .add_sticky_e6     (add_sticky_e6),
      .add_sign_e6       (add_sign_e6),
      .add_exp_e6        (add_exp_e6),
      .add_pref_e6       (add_pref_e6),
      .add_spec_e6       (add_spec_e6),
      .add_spec_class_e6 (add_spec_class_e6),
      .add_spec_sign_e6  (add_spec_sign_e6),
      .add_spec_pay_e6   (add_spec_pay_e6),
      .add_spec_flags_e6 (add_spec_flags_e6),
      .rnd_sign_e8       (rnd_sign_e8),
      .rnd_class_e8      (rnd_class_e8),
      .rnd_coef_e8       (rnd_coef_e8),
      .rnd_exp_e8        (rnd_exp_e8),
      .rnd_flags_e8      (rnd_flags_e8)
  );

  rdq_pak u_pak (
      .rnd_sign_e8  (rnd_sign_e8),
      .rnd_class_e8 (rnd_class_e8),
      .rnd_coef_e8  (rnd_coef_e8),
      .rnd_exp_e8   (rnd_exp_e8),
      .rnd_flags_e8 (rnd_flags_e8),
      .iss_format_e8(chain_format_e8),
      .iss_opcode_e8(RDQ_OP_DIV),
      .pak_data_e8  (pak_data_e8),
      .pak_flags_e8 (pak_flags_e8)
  );

endmodule
