// ============================================================================
// rdq_pipe_chain.v : pipeline chain from unpack to pack for unit tests
// ============================================================================
module rdq_pipe_chain (
    clk,
    rst_n,
    iss_valid_e1,
    iss_opcode_e1,
    iss_format_e1,
    iss_rm_e1,
    iss_src0_e1,
    iss_src1_e1,
    iss_src2_e1,
    iss_host_e1,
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
    valid_e8,
    opcode_e8,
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
  input wire [RDQ_DATA_W-1:0] iss_src0_e1;
  input wire [RDQ_DATA_W-1:0] iss_src1_e1;
  input wire [RDQ_DATA_W-1:0] iss_src2_e1;
  input wire [RDQ_HOST_W-1:0] iss_host_e1;
  input wire mul_valid_e4;
  input wire [RDQ_WIN_W-1:0] mul_sum_e4;
  input wire [RDQ_WIN_W-1:0] mul_carry_e4;
  input wire mul_cin_e4;
  input wire mul_sticky_e4;
  input wire mul_sign_e4;
  input wire [RDQ_EXP_W-1:0] mul_exp_e4;
  input wire [RDQ_EXP_W-1:0] mul_pref_e4;
  input wire mul_spec_e4;
  input wire [2:0] mul_spec_class_e4;
  input wire mul_spec_sign_e4;
  input wire [RDQ_COEF_W-1:0] mul_spec_pay_e4;
  input wire [RDQ_FLAG_W-1:0] mul_spec_flags_e4;
  output wire valid_e8;
  output wire [RDQ_OPC_W-1:0] opcode_e8;
  output wire [RDQ_DATA_W-1:0] pak_data_e8;
  output wire [RDQ_FLAG_W-1:0] pak_flags_e8;

  localparam integer STAGES = 8;

  // ---------------------------------------------------------------------------
  // Control line, as the issue unit keeps it
  // ---------------------------------------------------------------------------
  reg [STAGES:1] chain_valid;
  reg [RDQ_OPC_W-1:0] chain_opcode[1:STAGES];
  reg [RDQ_FMT_W-1:0] chain_format[1:STAGES];
  reg [RDQ_RM_W-1:0] chain_rm[1:STAGES];
  reg [RDQ_HOST_W-1:0] chain_host_e2;

  integer stage;

  always @* begin
    chain_valid[1]  = iss_valid_e1;
    chain_opcode[1] = iss_opcode_e1;
    chain_format[1] = iss_format_e1;
    chain_rm[1]     = iss_rm_e1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid[STAGES:2] <= {(STAGES - 1) {1'b0}};
      for (stage = 2; stage <= STAGES; stage = stage + 1) begin
        chain_opcode[stage] <= {RDQ_OPC_W{1'b0}};
        chain_format[stage] <= {RDQ_FMT_W{1'b0}};
        chain_rm[stage]     <= {RDQ_RM_W{1'b0}};
      end
      chain_host_e2 <= {RDQ_HOST_W{1'b0}};
    end else begin
      chain_valid[STAGES:2] <= chain_valid[STAGES-1:1];
      for (stage = 2; stage <= STAGES; stage = stage + 1) begin
        chain_opcode[stage] <= chain_opcode[stage-1];
        chain_format[stage] <= chain_format[stage-1];
        chain_rm[stage]     <= chain_rm[stage-1];
      end
      chain_host_e2 <= iss_host_e1;
    end
  end

  assign valid_e8  = chain_valid[STAGES];
  assign opcode_e8 = chain_opcode[STAGES];

  wire unp0_sign_e2;
  wire [2:0] unp0_class_e2;
  wire [RDQ_COEF_W-1:0] unp0_coef_e2;
  wire [RDQ_EXP_W-1:0] unp0_exp_e2;
  wire [RDQ_LZC_W-1:0] unp0_lzc_e2;
  wire [RDQ_BSIG_W-1:0] unp0_nsig_e2;
  wire [RDQ_EXP_W-1:0] unp0_nexp_e2;

  rdq_unp unp0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .format_e1(iss_format_e1),
      .data_e1  (iss_src0_e1),
      .sign_e2  (unp0_sign_e2),
      .class_e2 (unp0_class_e2),
      .coef_e2  (unp0_coef_e2),
      .exp_e2   (unp0_exp_e2),
      .lzc_e2   (unp0_lzc_e2),
      .nsig_e2  (unp0_nsig_e2),
      .nexp_e2  (unp0_nexp_e2)
  );

  wire unp1_sign_e2;
  wire [2:0] unp1_class_e2;
  wire [RDQ_COEF_W-1:0] unp1_coef_e2;
  wire [RDQ_EXP_W-1:0] unp1_exp_e2;
  wire [RDQ_LZC_W-1:0] unp1_lzc_e2;
  wire [RDQ_BSIG_W-1:0] unp1_nsig_e2;
  wire [RDQ_EXP_W-1:0] unp1_nexp_e2;

  rdq_unp unp1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .format_e1(iss_format_e1),
      .data_e1  (iss_src1_e1),
      .sign_e2  (unp1_sign_e2),
      .class_e2 (unp1_class_e2),
      .coef_e2  (unp1_coef_e2),
      .exp_e2   (unp1_exp_e2),
      .lzc_e2   (unp1_lzc_e2),
      .nsig_e2  (unp1_nsig_e2),
      .nexp_e2  (unp1_nexp_e2)
  );

  wire unp2_sign_e2;
  wire [2:0] unp2_class_e2;
  wire [RDQ_COEF_W-1:0] unp2_coef_e2;
  wire [RDQ_EXP_W-1:0] unp2_exp_e2;
  wire [RDQ_LZC_W-1:0] unp2_lzc_e2;
  wire [RDQ_BSIG_W-1:0] unp2_nsig_e2;
  wire [RDQ_EXP_W-1:0] unp2_nexp_e2;

  rdq_unp unp2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .format_e1(iss_format_e1),
      .data_e1  (iss_src2_e1),
      .sign_e2  (unp2_sign_e2),
      .class_e2 (unp2_class_e2),
      .coef_e2  (unp2_coef_e2),
      .exp_e2   (unp2_exp_e2),
      .lzc_e2   (unp2_lzc_e2),
      .nsig_e2  (unp2_nsig_e2),
      .nexp_e2  (unp2_nexp_e2)
  );

  wire [RDQ_WIN_W-1:0] aln_x_e4;
  wire [RDQ_WIN_W-1:0] aln_y_e4;
  wire aln_sticky_e4;
  wire aln_sub_e4;
  wire aln_sign_e4;
  wire [RDQ_EXP_W-1:0] aln_exp_e4;
  wire [RDQ_EXP_W-1:0] aln_pref_e4;
  wire [7:0] aln_rsh_e4;
  wire aln_spec_e4;
  wire [2:0] aln_spec_class_e4;
  wire aln_spec_sign_e4;
  wire [RDQ_COEF_W-1:0] aln_spec_pay_e4;
  wire [RDQ_FLAG_W-1:0] aln_spec_flags_e4;

  rdq_aln u_aln (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_valid_e2     (chain_valid[2]),
      .iss_opcode_e2    (chain_opcode[2]),
      .iss_format_e2    (chain_format[2]),
      .iss_valid_e3     (chain_valid[3]),
      .iss_host_e2      (chain_host_e2),
      .op0_sign_e2      (unp0_sign_e2),
      .op0_class_e2     (unp0_class_e2),
      .op0_coef_e2      (unp0_coef_e2),
      .op0_exp_e2       (unp0_exp_e2),
      .op0_lzc_e2       (unp0_lzc_e2),
      .op1_sign_e2      (unp1_sign_e2),
      .op1_class_e2     (unp1_class_e2),
      .op1_coef_e2      (unp1_coef_e2),
      .op1_exp_e2       (unp1_exp_e2),
      .op1_lzc_e2       (unp1_lzc_e2),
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
      .aln_spec_flags_e4(aln_spec_flags_e4)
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
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_valid_e4     (chain_valid[4]),
      .iss_opcode_e4(chain_opcode[4]),
      .iss_format_e4    (chain_format[4]),
      .iss_rm_e4        (chain_rm[4]),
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

  wire rnd_sign_e8;
  wire [2:0] rnd_class_e8;
  wire [RDQ_COEF_W-1:0] rnd_coef_e8;
  wire [RDQ_EXP_W-1:0] rnd_exp_e8;
  wire [RDQ_FLAG_W-1:0] rnd_flags_e8;

  rdq_rnd u_rnd (
      .clk              (clk),
      .rst_n            (rst_n),
      .iss_format_e6    (chain_format[6]),
      .iss_opcode_e6(chain_opcode[6]),
      .iss_rm_e6        (chain_rm[6]),
      .iss_format_e7    (chain_format[7]),
      .iss_opcode_e7(chain_opcode[7]),
      .iss_rm_e7        (chain_rm[7]),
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

  rdq_pak u_pak (
      .rnd_sign_e8  (rnd_sign_e8),
      .rnd_class_e8 (rnd_class_e8),
      .rnd_coef_e8  (rnd_coef_e8),
      .rnd_exp_e8   (rnd_exp_e8),
      .rnd_flags_e8 (rnd_flags_e8),
      .iss_format_e8(chain_format[8]),
      .iss_opcode_e8(chain_opcode[8]),
      .pak_data_e8  (pak_data_e8),
      .pak_flags_e8 (pak_flags_e8)
  );

endmodule
