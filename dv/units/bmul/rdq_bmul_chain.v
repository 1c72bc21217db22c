// ============================================================================
// rdq_bmul_chain.v : unpack, multiplier, adder, rounder and pack chain
// ============================================================================
module rdq_bmul_chain (
    clk,
    rst_n,
    is_valid,
    is_opcode,
    is_format,
    is_rm,
    is_host,
    is_src0,
    is_src1,
    is_src2,
    iss_flush,
    ctl_valid_e4,
    bmul_valid_e4,
    bmul_chk_e6,
    bmul_sum_e4,
    bmul_carry_e4,
    bmul_cin_e4,
    bmul_sticky_e4,
    bmul_sign_e4,
    bmul_exp_e4,
    bmul_spec_e4,
    pak_data_e8,
    pak_flags_e8,
    ctl_valid_e8
);
  `include "rdq_defs.vh"

  localparam integer CHAIN_SLOTS = 64;
  localparam integer CHAIN_CTL_W = 1 + RDQ_OPC_W + RDQ_FMT_W + RDQ_RM_W;

  input wire clk;
  input wire rst_n;
  input wire is_valid;
  input wire [RDQ_OPC_W-1:0] is_opcode;
  input wire [RDQ_FMT_W-1:0] is_format;
  input wire [RDQ_RM_W-1:0] is_rm;
  input wire [RDQ_HOST_W-1:0] is_host;
  input wire [RDQ_DATA_W-1:0] is_src0;
  input wire [RDQ_DATA_W-1:0] is_src1;
  input wire [RDQ_DATA_W-1:0] is_src2;
  input wire iss_flush;
  output wire ctl_valid_e4;
  output wire bmul_valid_e4;
  output wire [2:0] bmul_chk_e6;
  output wire [RDQ_WIN_W-1:0] bmul_sum_e4;
  output wire [RDQ_WIN_W-1:0] bmul_carry_e4;
  output wire bmul_cin_e4;
  output wire bmul_sticky_e4;
  output wire bmul_sign_e4;
  output wire [RDQ_EXP_W-1:0] bmul_exp_e4;
  output wire bmul_spec_e4;
  output wire [RDQ_DATA_W-1:0] pak_data_e8;
  output wire [RDQ_FLAG_W-1:0] pak_flags_e8;
  output wire ctl_valid_e8;

  // ---------------------------------------------------------------------------
  // Control line to E2
  // ---------------------------------------------------------------------------
  reg iss_valid_e1;
  reg [RDQ_OPC_W-1:0] iss_opcode_e1;
  reg [RDQ_FMT_W-1:0] iss_format_e1;
  reg [RDQ_RM_W-1:0] iss_rm_e1;
  reg [RDQ_HOST_W-1:0] iss_host_e1;
  reg [RDQ_DATA_W-1:0] iss_src0_e1;
  reg [RDQ_DATA_W-1:0] iss_src1_e1;
  reg [RDQ_DATA_W-1:0] iss_src2_e1;
  reg [RDQ_OPC_W-1:0] iss_opcode_e2;
  reg [RDQ_FMT_W-1:0] iss_format_e2;
  reg [RDQ_RM_W-1:0] iss_rm_e2;
  reg [RDQ_HOST_W-1:0] iss_host_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_valid_e1 <= 1'b0;
    end else begin
      iss_valid_e1 <= is_valid & ~iss_flush;
    end
  end

  always @(posedge clk) begin
    iss_opcode_e1 <= is_opcode;
    iss_format_e1 <= is_format;
    iss_rm_e1     <= is_rm;
    iss_host_e1   <= is_host;
    iss_src0_e1   <= is_src0;
    iss_src1_e1   <= is_src1;
    iss_src2_e1   <= is_src2;
    iss_opcode_e2 <= iss_opcode_e1;
    iss_format_e2 <= iss_format_e1;
    iss_rm_e2     <= iss_rm_e1;
    iss_host_e2   <= iss_host_e1;
  end

  // ---------------------------------------------------------------------------
  // E4 reservation, as issue keeps it
  // ---------------------------------------------------------------------------
  // Slot j reaches E4 in j + 1 cycles. An operation issued in t is written
  // to slot k - 1, so it is at E4 in t + k.
  wire is_fma = is_opcode == RDQ_OP_FMA;
  wire is_dcvt = (is_opcode == RDQ_OP_CVTSF) | (is_opcode == RDQ_OP_CVTUF) |
      (is_opcode == RDQ_OP_CVTFS) | (is_opcode == RDQ_OP_CVTFU);
  wire is_cvdb = (is_opcode == RDQ_OP_CVTB64) | (is_opcode == RDQ_OP_CVTB128);
  wire is_cvbd = (is_opcode == RDQ_OP_CVTD32) | (is_opcode == RDQ_OP_CVTD64) |
      (is_opcode == RDQ_OP_CVTD128);
  wire [5:0] is_slot = is_fma ? RDQ_K_FMA[5:0] - 6'd1 :
      is_dcvt ? RDQ_K_DCVT[5:0] - 6'd1 : is_cvdb ? RDQ_K_CVDB[5:0] - 6'd1 :
      is_cvbd ? RDQ_K_CVBD[5:0] - 6'd1 : RDQ_K_BMUL[5:0] - 6'd1;

  reg [CHAIN_CTL_W-1:0] chain_slot[0:CHAIN_SLOTS-1];
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (slot = 0; slot < CHAIN_SLOTS; slot = slot + 1) begin
        chain_slot[slot] <= {CHAIN_CTL_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < CHAIN_SLOTS - 1; slot = slot + 1) begin
        chain_slot[slot] <= iss_flush ? {CHAIN_CTL_W{1'b0}} : chain_slot[slot+1];
      end
      chain_slot[CHAIN_SLOTS-1] <= {CHAIN_CTL_W{1'b0}};
      if (is_valid & ~iss_flush) begin
        chain_slot[is_slot] <= {1'b1, is_opcode, is_format, is_rm};
      end
    end
  end

  wire [CHAIN_CTL_W-1:0] chain_ctl_e4 = chain_slot[0];
  wire iss_valid_e4 = chain_ctl_e4[CHAIN_CTL_W-1];
  wire [RDQ_OPC_W-1:0] iss_opcode_e4 = chain_ctl_e4[RDQ_FMT_W+RDQ_RM_W+:RDQ_OPC_W];
  wire [RDQ_FMT_W-1:0] iss_format_e4 = chain_ctl_e4[RDQ_RM_W+:RDQ_FMT_W];
  wire [RDQ_RM_W-1:0] iss_rm_e4 = chain_ctl_e4[RDQ_RM_W-1:0];

  assign ctl_valid_e4 = iss_valid_e4;

  // ---------------------------------------------------------------------------
  // Control line, E5 to E8
  // ---------------------------------------------------------------------------
  reg [CHAIN_CTL_W-1:0] chain_ctl_e5;
  reg [CHAIN_CTL_W-1:0] chain_ctl_e6;
  reg [CHAIN_CTL_W-1:0] chain_ctl_e7;
  reg [CHAIN_CTL_W-1:0] chain_ctl_e8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_ctl_e5 <= {CHAIN_CTL_W{1'b0}};
      chain_ctl_e6 <= {CHAIN_CTL_W{1'b0}};
      chain_ctl_e7 <= {CHAIN_CTL_W{1'b0}};
      chain_ctl_e8 <= {CHAIN_CTL_W{1'b0}};
    end else begin
      chain_ctl_e5 <= chain_ctl_e4;
      chain_ctl_e6 <= chain_ctl_e5;
      chain_ctl_e7 <= chain_ctl_e6;
      chain_ctl_e8 <= chain_ctl_e7;
    end
  end

  assign ctl_valid_e8 = chain_ctl_e8[CHAIN_CTL_W-1];

  // ---------------------------------------------------------------------------
  // Unpack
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
  wire unp2_sign_e2;
  wire [2:0] unp2_class_e2;
  wire [RDQ_COEF_W-1:0] unp2_coef_e2;
  wire [RDQ_EXP_W-1:0] unp2_exp_e2;
  wire [RDQ_LZC_W-1:0] unp2_lzc_e2;
  wire [RDQ_BSIG_W-1:0] unp2_nsig_e2;
  wire [RDQ_EXP_W-1:0] unp2_nexp_e2;

  rdq_unp u_unp0 (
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

  rdq_unp u_unp1 (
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

  rdq_unp u_unp2 (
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

  // ---------------------------------------------------------------------------
  // Multiplier
  // ---------------------------------------------------------------------------
  wire [RDQ_EXP_W-1:0] bmul_pref_e4;
  wire [2:0] bmul_spec_class_e4;
  wire bmul_spec_sign_e4;
  wire [RDQ_COEF_W-1:0] bmul_spec_pay_e4;
  wire [RDQ_FLAG_W-1:0] bmul_spec_flags_e4;

  rdq_bmul u_bmul (
      .clk               (clk),
      .rst_n             (rst_n),
      .iss_valid_e1      (iss_valid_e1),
      .iss_opcode_e1     (iss_opcode_e1),
      .iss_format_e1     (iss_format_e1),
      .iss_opcode_e2     (iss_opcode_e2),
      .iss_format_e2     (iss_format_e2),
      .iss_rm_e2         (iss_rm_e2),
      .iss_host_e2       (iss_host_e2),
      .unp0_sign_e2      (unp0_sign_e2),
      .unp0_class_e2     (unp0_class_e2),
      .unp0_coef_e2      (unp0_coef_e2),
      .unp0_exp_e2       (unp0_exp_e2),
      .unp0_lzc_e2       (unp0_lzc_e2),
      .unp0_nsig_e2      (unp0_nsig_e2),
      .unp0_nexp_e2      (unp0_nexp_e2),
      .unp1_sign_e2      (unp1_sign_e2),
      .unp1_class_e2     (unp1_class_e2),
      .unp1_coef_e2      (unp1_coef_e2),
      .unp1_exp_e2       (unp1_exp_e2),
      .unp1_lzc_e2       (unp1_lzc_e2),
      .unp1_nsig_e2      (unp1_nsig_e2),
      .unp1_nexp_e2      (unp1_nexp_e2),
      .unp2_sign_e2      (unp2_sign_e2),
      .unp2_class_e2     (unp2_class_e2),
      .unp2_coef_e2      (unp2_coef_e2),
      .unp2_exp_e2       (unp2_exp_e2),
      .unp2_lzc_e2       (unp2_lzc_e2),
      .unp2_nsig_e2      (unp2_nsig_e2),
      .unp2_nexp_e2      (unp2_nexp_e2),
      .iss_flush         (iss_flush),
      .bmul_valid_e4     (bmul_valid_e4),
      .bmul_sum_e4       (bmul_sum_e4),
      .bmul_carry_e4     (bmul_carry_e4),
      .bmul_cin_e4       (bmul_cin_e4),
      .bmul_sticky_e4    (bmul_sticky_e4),
      .bmul_sign_e4      (bmul_sign_e4),
      .bmul_exp_e4       (bmul_exp_e4),
      .bmul_pref_e4      (bmul_pref_e4),
      .bmul_spec_e4      (bmul_spec_e4),
      .bmul_spec_class_e4(bmul_spec_class_e4),
      .bmul_spec_sign_e4 (bmul_spec_sign_e4),
      .bmul_spec_pay_e4  (bmul_spec_pay_e4),
      .bmul_spec_flags_e4(bmul_spec_flags_e4),
      .bmul_chk_e6       (bmul_chk_e6)
  );

  // ---------------------------------------------------------------------------
  // Adder, rounder and pack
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
      .iss_valid_e4     (1'b0),
      .iss_opcode_e4    (iss_opcode_e4),
      .iss_format_e4    (iss_format_e4),
      .iss_rm_e4        (iss_rm_e4),
      .aln_x_e4         ({RDQ_WIN_W{1'b0}}),
      .aln_y_e4         ({RDQ_WIN_W{1'b0}}),
      .aln_sticky_e4    (1'b0),
      .aln_sub_e4       (1'b0),
      .aln_sign_e4      (1'b0),
      .aln_exp_e4       ({RDQ_EXP_W{1'b0}}),
      .aln_pref_e4      ({RDQ_EXP_W{1'b0}}),
      .aln_rsh_e4       (8'd0),
      .aln_spec_e4      (1'b0),
      .aln_spec_class_e4(3'd0),
      .aln_spec_sign_e4 (1'b0),
      .aln_spec_pay_e4  ({RDQ_COEF_W{1'b0}}),
      .aln_spec_flags_e4({RDQ_FLAG_W{1'b0}}),
      .mul_valid_e4     (bmul_valid_e4),
      .mul_sum_e4       (bmul_sum_e4),
      .mul_carry_e4     (bmul_carry_e4),
      .mul_cin_e4       (bmul_cin_e4),
      .mul_sticky_e4    (bmul_sticky_e4),
      .mul_sign_e4      (bmul_sign_e4),
      .mul_exp_e4       (bmul_exp_e4),
      .mul_pref_e4      (bmul_pref_e4),
      .mul_spec_e4      (bmul_spec_e4),
      .mul_spec_class_e4(bmul_spec_class_e4),
      .mul_spec_sign_e4 (bmul_spec_sign_e4),
      .mul_spec_pay_e4  (bmul_spec_pay_e4),
      .mul_spec_flags_e4(bmul_spec_flags_e4),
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
      .iss_opcode_e6    (chain_ctl_e6[RDQ_FMT_W+RDQ_RM_W+:RDQ_OPC_W]),
      .iss_format_e6    (chain_ctl_e6[RDQ_RM_W+:RDQ_FMT_W]),
      .iss_rm_e6        (chain_ctl_e6[RDQ_RM_W-1:0]),
      .iss_opcode_e7    (chain_ctl_e7[RDQ_FMT_W+RDQ_RM_W+:RDQ_OPC_W]),
      .iss_format_e7    (chain_ctl_e7[RDQ_RM_W+:RDQ_FMT_W]),
      .iss_rm_e7        (chain_ctl_e7[RDQ_RM_W-1:0]),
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
      .iss_format_e8(chain_ctl_e8[RDQ_RM_W+:RDQ_FMT_W]),
      .iss_opcode_e8(chain_ctl_e8[RDQ_FMT_W+RDQ_RM_W+:RDQ_OPC_W]),
      .pak_data_e8  (pak_data_e8),
      .pak_flags_e8 (pak_flags_e8)
  );

endmodule
