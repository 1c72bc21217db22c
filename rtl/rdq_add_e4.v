// ============================================================================
// rdq_add_e4.v : round position, injection and precorrection, E4
// ============================================================================
module rdq_add_e4 (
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
    add_grp_gen_e4,
    add_grp_prop_e4,
    add_dec_e4,
    add_xi_e4,
    add_ys_e4,
    add_prop_e5,
    add_gen_e5,
    add_lza_e5,
    add_dec_e5,
    add_cin_e5,
    add_mode_e5,
    add_cextra_e5,
    add_sub_e5,
    add_near_e5,
    add_rpos_e5,
    add_lmin_e5,
    add_sticky_e5,
    add_sign_e5,
    add_exp_e5,
    add_pref_e5,
    add_spec_e5,
    add_spec_class_e5,
    add_spec_sign_e5,
    add_spec_pay_e5,
    add_spec_flags_e5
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

  output wire [RDQ_WIN_DIG-1:0] add_grp_gen_e4;
  output wire [RDQ_WIN_DIG-1:0] add_grp_prop_e4;
  output wire add_dec_e4;
  output wire [RDQ_WIN_W-1:0] add_xi_e4;
  output wire [RDQ_WIN_W-1:0] add_ys_e4;

  output reg [RDQ_WIN_W-1:0] add_prop_e5;
  output reg [RDQ_WIN_DIG*(ADD_DIG_BITS-1)-1:0] add_gen_e5;
  output reg [RDQ_WIN_W-1:0] add_lza_e5;
  output reg add_dec_e5;
  output reg add_cin_e5;
  output reg [ADD_MODE_W-1:0] add_mode_e5;
  output reg add_cextra_e5;
  output reg add_sub_e5;
  output reg add_near_e5;
  output reg [ADD_POS_W-1:0] add_rpos_e5;
  output reg add_lmin_e5;
  output reg add_sticky_e5;
  output reg add_sign_e5;
  output reg [RDQ_EXP_W-1:0] add_exp_e5;
  output reg [RDQ_EXP_W-1:0] add_pref_e5;
  output reg add_spec_e5;
  output reg [ADD_CLS_W-1:0] add_spec_class_e5;
  output reg add_spec_sign_e5;
  output reg [RDQ_COEF_W-1:0] add_spec_pay_e5;
  output reg [RDQ_FLAG_W-1:0] add_spec_flags_e5;

  genvar bit_index;
  genvar group;
  genvar edge_index;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // AND-OR select of one low byte by a one-hot edge select
  function [ADD_POS_W-1:0] edge_low;
    input [ADD_EDGES*ADD_POS_W-1:0] lows;
    input [ADD_EDGES-1:0] select;
    integer index;
    begin
      edge_low = {ADD_POS_W{1'b0}};
      for (index = 0; index < ADD_EDGES; index = index + 1) begin
        edge_low = edge_low | (lows[index*ADD_POS_W+:ADD_POS_W] & {ADD_POS_W{select[index]}});
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Operand select
  // ---------------------------------------------------------------------------
  // Integer conversions from a decimal source come from the multiplier as a
  // binary integer, which is rounded like a binary value.
  reg add_int_e4;

  always @* begin
    case (iss_opcode_e4)
      RDQ_OP_CVTFS, RDQ_OP_CVTFU: add_int_e4 = 1'b1;
      default: add_int_e4 = 1'b0;
    endcase
  end

  // Conversions between the radixes carry their source format, and the
  // opcode names the result format
  reg add_to_dec_e4;
  reg add_to_bin_e4;

  always @* begin
    case (iss_opcode_e4)
      RDQ_OP_CVTD32, RDQ_OP_CVTD64, RDQ_OP_CVTD128: add_to_dec_e4 = 1'b1;
      default: add_to_dec_e4 = 1'b0;
    endcase
    case (iss_opcode_e4)
      RDQ_OP_CVTB64, RDQ_OP_CVTB128: add_to_bin_e4 = 1'b1;
      default: add_to_bin_e4 = 1'b0;
    endcase
  end

  wire add_dec_fmt_e4 = ~add_to_bin_e4 &
      ((iss_format_e4 == RDQ_FMT_D64) | (iss_format_e4 == RDQ_FMT_D128));
  assign add_dec_e4 = ~(mul_valid_e4 & add_int_e4) & (add_dec_fmt_e4 | add_to_dec_e4);
  // Narrowing from decimal128 rounds with the decimal64 parameters
  reg add_cvtn_e4;

  always @* begin
    case (iss_opcode_e4)
      RDQ_OP_CVTN: add_cvtn_e4 = 1'b1;
      default: add_cvtn_e4 = 1'b0;
    endcase
  end

  wire add_d128_e4 = ((iss_format_e4 == RDQ_FMT_D128) & ~add_cvtn_e4) |
      (iss_opcode_e4 == RDQ_OP_CVTD128);
  wire add_d32_e4 = ((iss_format_e4 == RDQ_FMT_D64) & add_cvtn_e4) |
      (iss_opcode_e4 == RDQ_OP_CVTD32);
  wire add_b64_e4 = ((iss_format_e4 == RDQ_FMT_B128) & add_cvtn_e4) |
      (iss_opcode_e4 == RDQ_OP_CVTB64);

  // One-hot edge select, decoded from the control flops ahead of the
  // position arithmetic
  wire [ADD_EDGES-1:0] add_edge_e4;

  assign add_edge_e4[ADD_EDGE_B128] = ~add_dec_e4 & ~add_b64_e4;
  assign add_edge_e4[ADD_EDGE_D128] = add_dec_e4 & add_d128_e4;
  assign add_edge_e4[ADD_EDGE_D64]  = add_dec_e4 & ~add_d128_e4 & ~add_d32_e4;
  assign add_edge_e4[ADD_EDGE_D32]  = add_dec_e4 & add_d32_e4;
  assign add_edge_e4[ADD_EDGE_B64]  = ~add_dec_e4 & add_b64_e4;

  wire add_sub_e4 = ~mul_valid_e4 & aln_sub_e4;
  wire add_sticky_e4 = mul_valid_e4 ? mul_sticky_e4 : aln_sticky_e4;
  wire add_sign_e4 = mul_valid_e4 ? mul_sign_e4 : aln_sign_e4;
  wire [RDQ_EXP_W-1:0] add_exp_e4 = mul_valid_e4 ? mul_exp_e4 : aln_exp_e4;
  wire [RDQ_EXP_W-1:0] add_pref_e4 = mul_valid_e4 ? mul_pref_e4 : aln_pref_e4;
  wire add_cin_mul_e4 = mul_valid_e4 & mul_cin_e4;

  // No shift of Y in a subtraction: exact, and Y may be the larger operand
  wire add_aln_exact_e4 = aln_sub_e4 & (aln_rsh_e4 == {ADD_POS_W{1'b0}});
  wire add_exact_e4 = ~mul_valid_e4 & add_aln_exact_e4;
  wire add_near_e4 = add_sub_e4 & (aln_rsh_e4 <= 8'd1);

  // ---------------------------------------------------------------------------
  // Injection modes
  // ---------------------------------------------------------------------------
  wire add_rm_near_e4 = (iss_rm_e4 == RDQ_RM_RNE) | (iss_rm_e4 == RDQ_RM_RNA);
  wire add_rm_up_e4 = iss_rm_e4 == RDQ_RM_RUP;
  wire add_rm_down_e4 = iss_rm_e4 == RDQ_RM_RDN;
  wire add_rm_away_e4 = (add_rm_up_e4 & ~add_sign_e4) | (add_rm_down_e4 & add_sign_e4);
  wire add_inj_near_e4 = ~add_exact_e4 & add_rm_near_e4;
  wire add_inj_away_e4 = ~add_exact_e4 & add_rm_away_e4;
  wire [ADD_MODE_W-1:0] add_mode_e4 = add_inj_near_e4 ? ADD_MODE_NEAR :
      add_inj_away_e4 ? ADD_MODE_AWAY : ADD_MODE_NONE;

  wire add_aln_near_e4 = ~add_aln_exact_e4 & add_rm_near_e4;
  wire add_aln_away_e4 = ~add_aln_exact_e4 &
      ((add_rm_up_e4 & ~aln_sign_e4) | (add_rm_down_e4 & aln_sign_e4));
  wire add_mul_near_e4 = add_rm_near_e4;
  wire add_mul_away_e4 = (add_rm_up_e4 & ~mul_sign_e4) | (add_rm_down_e4 & mul_sign_e4);

  // ---------------------------------------------------------------------------
  // Candidate positions of each source
  // ---------------------------------------------------------------------------
  // Both sources are decoded in parallel and mul_valid_e4 picks the sum
  // input last, because the position arithmetic is the long path of E4. A
  // candidate c - e against a fixed c needs no subtraction: its range comes
  // from comparing e with c and c - 256, and its low byte from the low bytes.
  wire signed [RDQ_EXP_W-1:0] add_aln_exp_s_e4 = aln_exp_e4;
  wire signed [RDQ_EXP_W-1:0] add_aln_pref_s_e4 = aln_pref_e4;
  wire signed [RDQ_EXP_W-1:0] add_mul_exp_s_e4 = mul_exp_e4;
  wire signed [RDQ_EXP_W-1:0] add_mul_pref_s_e4 = mul_pref_e4;

  wire [ADD_EDGES-1:0] add_aln_sub_in_e4;
  wire [ADD_EDGES-1:0] add_aln_sub_far_e4;
  wire [ADD_EDGES*ADD_POS_W-1:0] add_aln_sub_low_e4;
  wire [ADD_EDGES-1:0] add_mul_sub_in_e4;
  wire [ADD_EDGES-1:0] add_mul_sub_far_e4;
  wire [ADD_EDGES*ADD_POS_W-1:0] add_mul_sub_low_e4;
  wire [ADD_EDGES-1:0] add_aln_sub_pref_e4;
  wire [ADD_EDGES-1:0] add_mul_sub_pref_e4;

  // Lowest positions of each result format, in edge order
  generate
    for (group = 0; group < ADD_EDGES; group = group + 1) begin : g_lowest
      localparam integer LOWEST = (group == ADD_EDGE_B128) ? ADD_B128_LMIN_VALUE :
          (group == ADD_EDGE_D128) ? ADD_D128_QMIN_VALUE :
          (group == ADD_EDGE_D64) ? ADD_D64_QMIN_VALUE :
          (group == ADD_EDGE_D32) ? ADD_D32_QMIN_VALUE : ADD_B64_LMIN_VALUE;
      localparam integer LOWEST_FAR = LOWEST - 256;
      localparam signed [RDQ_EXP_W-1:0] EDGE = LOWEST[RDQ_EXP_W-1:0];
      localparam signed [RDQ_EXP_W-1:0] EDGE_FAR = LOWEST_FAR[RDQ_EXP_W-1:0];
      localparam [ADD_POS_W-1:0] EDGE_LOW = EDGE[ADD_POS_W-1:0];

      assign add_aln_sub_in_e4[group] = add_aln_exp_s_e4 <= EDGE;
      assign add_aln_sub_far_e4[group] = add_aln_exp_s_e4 <= EDGE_FAR;
      assign add_aln_sub_low_e4[group*ADD_POS_W+:ADD_POS_W] = EDGE_LOW - aln_exp_e4[ADD_POS_W-1:0];
      assign add_aln_sub_pref_e4[group] = add_aln_pref_s_e4 <= EDGE;
      assign add_mul_sub_in_e4[group] = add_mul_exp_s_e4 <= EDGE;
      assign add_mul_sub_far_e4[group] = add_mul_exp_s_e4 <= EDGE_FAR;
      assign add_mul_sub_low_e4[group*ADD_POS_W+:ADD_POS_W] = EDGE_LOW - mul_exp_e4[ADD_POS_W-1:0];
      assign add_mul_sub_pref_e4[group] = add_mul_pref_s_e4 <= EDGE;
    end
  endgenerate

  wire signed [ADD_WIDE_W-1:0] add_aln_lpref_e4 = {{2{aln_pref_e4[RDQ_EXP_W-1]}}, aln_pref_e4} -
      {{2{aln_exp_e4[RDQ_EXP_W-1]}}, aln_exp_e4};
  wire signed [ADD_WIDE_W-1:0] add_mul_lpref_e4 = {{2{mul_pref_e4[RDQ_EXP_W-1]}}, mul_pref_e4} -
      {{2{mul_exp_e4[RDQ_EXP_W-1]}}, mul_exp_e4};
  wire add_aln_pref_in_e4 = add_aln_pref_s_e4 >= add_aln_exp_s_e4;
  wire add_aln_pref_far_e4 = add_aln_lpref_e4 > 18'sd255;
  // A decimal result from a binary source never rounds at its preferred
  // exponent. Its pref of 0 only gives an exact zero its exponent, and an
  // exact non-zero result arrives already stripped to its final exponent.
  wire add_mul_pref_in_e4 = ~add_to_dec_e4 & (add_mul_pref_s_e4 >= add_mul_exp_s_e4);
  wire add_mul_pref_far_e4 = ~add_to_dec_e4 & (add_mul_lpref_e4 > 18'sd255);

  wire add_aln_sub_lcase_e4 = aln_sub_e4 & ~add_aln_exact_e4;

  // ---------------------------------------------------------------------------
  // Round position
  // ---------------------------------------------------------------------------
  // l = min(ltop, max(lcase, lpref, lsub)), where lpref only counts for
  // decimal. Every comparison is made on its own from the decoded ranges,
  // and lsub >= lpref reduces to lowest >= pref.
  wire [ADD_POS_W-1:0] add_ltop_e4 = add_dec_e4 ? ADD_DEC_LTOP[ADD_POS_W-1:0] :
      ADD_BIN_LTOP[ADD_POS_W-1:0];
  wire [ADD_POS_W-1:0] add_aln_lcase_e4 = add_dec_e4 ?
      (add_aln_sub_lcase_e4 ? ADD_DEC_LSUB[ADD_POS_W-1:0] : ADD_DEC_LADD[ADD_POS_W-1:0]) :
      (aln_sub_e4 ? ADD_BIN_LSUB[ADD_POS_W-1:0] : ADD_BIN_LADD[ADD_POS_W-1:0]);
  wire [ADD_POS_W-1:0] add_mul_lcase_e4 = add_dec_e4 ? ADD_DEC_LADD[ADD_POS_W-1:0] :
      ADD_BIN_LADD[ADD_POS_W-1:0];
  wire add_aln_sub_in_sel_e4 = |(add_aln_sub_in_e4 & add_edge_e4);
  wire add_aln_sub_far_sel_e4 = |(add_aln_sub_far_e4 & add_edge_e4);
  wire [ADD_POS_W-1:0] add_aln_sub_low_sel_e4 = edge_low(add_aln_sub_low_e4, add_edge_e4);
  wire add_mul_sub_in_sel_e4 = |(add_mul_sub_in_e4 & add_edge_e4);
  wire add_mul_sub_far_sel_e4 = |(add_mul_sub_far_e4 & add_edge_e4);
  wire [ADD_POS_W-1:0] add_mul_sub_low_sel_e4 = edge_low(add_mul_sub_low_e4, add_edge_e4);
  wire [ADD_POS_W-1:0] add_aln_pref_low_e4 = add_aln_lpref_e4[ADD_POS_W-1:0];
  wire [ADD_POS_W-1:0] add_mul_pref_low_e4 = add_mul_lpref_e4[ADD_POS_W-1:0];

  wire add_aln_pref_wins_e4 = add_dec_e4 & (add_aln_pref_far_e4 |
      (add_aln_pref_in_e4 & (add_aln_pref_low_e4 > add_aln_lcase_e4)));
  wire add_aln_sub_case_e4 = add_aln_sub_far_sel_e4 |
      (add_aln_sub_in_sel_e4 & (add_aln_sub_low_sel_e4 >= add_aln_lcase_e4));
  wire add_aln_lmin_e4 = add_aln_pref_wins_e4 ? |(add_aln_sub_pref_e4 & add_edge_e4) :
      add_aln_sub_case_e4;
  wire add_aln_pref_over_e4 = add_aln_pref_far_e4 |
      (add_aln_pref_in_e4 & (add_aln_pref_low_e4 > add_ltop_e4));
  wire add_aln_sub_over_e4 = add_aln_sub_far_sel_e4 |
      (add_aln_sub_in_sel_e4 & (add_aln_sub_low_sel_e4 > add_ltop_e4));
  wire add_aln_over_e4 = add_aln_lmin_e4 ? add_aln_sub_over_e4 :
      (add_aln_pref_wins_e4 & add_aln_pref_over_e4);
  wire [ADD_POS_W-1:0] add_aln_rpos_e4 = add_aln_over_e4 ? add_ltop_e4 :
      add_aln_lmin_e4 ? add_aln_sub_low_sel_e4 :
      add_aln_pref_wins_e4 ? add_aln_pref_low_e4 : add_aln_lcase_e4;

  wire add_mul_pref_wins_e4 = add_dec_e4 & (add_mul_pref_far_e4 |
      (add_mul_pref_in_e4 & (add_mul_pref_low_e4 > add_mul_lcase_e4)));
  wire add_mul_sub_case_e4 = add_mul_sub_far_sel_e4 |
      (add_mul_sub_in_sel_e4 & (add_mul_sub_low_sel_e4 >= add_mul_lcase_e4));
  wire add_mul_lmin_e4 = add_mul_pref_wins_e4 ? |(add_mul_sub_pref_e4 & add_edge_e4) :
      add_mul_sub_case_e4;
  wire add_mul_pref_over_e4 = add_mul_pref_far_e4 |
      (add_mul_pref_in_e4 & (add_mul_pref_low_e4 > add_ltop_e4));
  wire add_mul_sub_over_e4 = add_mul_sub_far_sel_e4 |
      (add_mul_sub_in_sel_e4 & (add_mul_sub_low_sel_e4 > add_ltop_e4));
  wire add_mul_over_e4 = add_mul_lmin_e4 ? add_mul_sub_over_e4 :
      (add_mul_pref_wins_e4 & add_mul_pref_over_e4);
  wire [ADD_POS_W-1:0] add_mul_rpos_e4 = add_mul_over_e4 ? add_ltop_e4 :
      add_mul_lmin_e4 ? add_mul_sub_low_sel_e4 :
      add_mul_pref_wins_e4 ? add_mul_pref_low_e4 : add_mul_lcase_e4;

  // A position above the window only comes from a multiplier result outside
  // its contract. It is clamped so the masks stay one-hot.
  wire add_lmin_e4 = mul_valid_e4 ? add_mul_lmin_e4 : add_aln_lmin_e4;
  wire [ADD_POS_W-1:0] add_rpos_e4 = mul_valid_e4 ? add_mul_rpos_e4 : add_aln_rpos_e4;

  // ---------------------------------------------------------------------------
  // Position masks
  // ---------------------------------------------------------------------------
  // Position p lies below l exactly when it lies below ltop and below one of
  // the candidates. Position p is l - 1 when p is below l and p + 1 is not.
  wire [RDQ_WIN_DIG:0] add_aln_dbelow_e4;
  wire [RDQ_WIN_DIG:0] add_mul_dbelow_e4;
  wire [RDQ_WIN_W:0] add_aln_bbelow_e4;
  wire [RDQ_WIN_W:0] add_mul_bbelow_e4;

  assign add_aln_dbelow_e4[RDQ_WIN_DIG] = 1'b0;
  assign add_mul_dbelow_e4[RDQ_WIN_DIG] = 1'b0;
  assign add_aln_bbelow_e4[RDQ_WIN_W]   = 1'b0;
  assign add_mul_bbelow_e4[RDQ_WIN_W]   = 1'b0;

  generate
    for (group = 0; group < RDQ_WIN_DIG; group = group + 1) begin : g_dpos
      localparam [ADD_POS_W-1:0] POS = group[ADD_POS_W-1:0];

      if (group >= ADD_DEC_LTOP_VALUE) begin : g_top
        assign add_aln_dbelow_e4[group] = 1'b0;
        assign add_mul_dbelow_e4[group] = 1'b0;
      end else begin : g_below
        wire aln_lcase = (group == 0) | ((group == 1) & ~add_aln_sub_lcase_e4);
        wire mul_lcase = group <= 1;
        wire aln_pref = add_aln_pref_far_e4 |
            (add_aln_pref_in_e4 & (POS < add_aln_lpref_e4[ADD_POS_W-1:0]));
        wire mul_pref = add_mul_pref_far_e4 |
            (add_mul_pref_in_e4 & (POS < add_mul_lpref_e4[ADD_POS_W-1:0]));
        wire [ADD_EDGES-1:0] aln_sub;
        wire [ADD_EDGES-1:0] mul_sub;

        for (
            edge_index = ADD_EDGE_D128; edge_index <= ADD_EDGE_D32; edge_index = edge_index + 1
        ) begin : g_edge
          assign aln_sub[edge_index] = add_aln_sub_far_e4[edge_index] |
              (add_aln_sub_in_e4[edge_index] &
               (POS < add_aln_sub_low_e4[edge_index*ADD_POS_W+:ADD_POS_W]));
          assign mul_sub[edge_index] = add_mul_sub_far_e4[edge_index] |
              (add_mul_sub_in_e4[edge_index] &
               (POS < add_mul_sub_low_e4[edge_index*ADD_POS_W+:ADD_POS_W]));
        end
        assign aln_sub[ADD_EDGE_B128] = 1'b0;
        assign aln_sub[ADD_EDGE_B64] = 1'b0;
        assign mul_sub[ADD_EDGE_B128] = 1'b0;
        assign mul_sub[ADD_EDGE_B64] = 1'b0;

        assign add_aln_dbelow_e4[group] = aln_lcase | aln_pref | (|(aln_sub & add_edge_e4));
        assign add_mul_dbelow_e4[group] = mul_lcase | mul_pref | (|(mul_sub & add_edge_e4));
      end
    end

    for (bit_index = 0; bit_index < RDQ_WIN_W; bit_index = bit_index + 1) begin : g_bpos
      localparam [ADD_POS_W-1:0] POS = bit_index[ADD_POS_W-1:0];
      localparam [ADD_POS_W-1:0] BIN_LSUB = ADD_BIN_LSUB[ADD_POS_W-1:0];

      if (bit_index >= ADD_BIN_LTOP_VALUE) begin : g_top
        assign add_aln_bbelow_e4[bit_index] = 1'b0;
        assign add_mul_bbelow_e4[bit_index] = 1'b0;
      end else begin : g_below
        wire aln_lcase = (POS < BIN_LSUB) | ((POS == BIN_LSUB) & ~aln_sub_e4);
        wire mul_lcase = POS <= BIN_LSUB;
        localparam integer B64_LOW = ADD_EDGE_B64 * ADD_POS_W;

        wire aln_b128 = add_aln_sub_far_e4[ADD_EDGE_B128] |
            (add_aln_sub_in_e4[ADD_EDGE_B128] & (POS < add_aln_sub_low_e4[ADD_POS_W-1:0]));
        wire mul_b128 = add_mul_sub_far_e4[ADD_EDGE_B128] |
            (add_mul_sub_in_e4[ADD_EDGE_B128] & (POS < add_mul_sub_low_e4[ADD_POS_W-1:0]));
        wire aln_b64 = add_aln_sub_far_e4[ADD_EDGE_B64] |
            (add_aln_sub_in_e4[ADD_EDGE_B64] & (POS < add_aln_sub_low_e4[B64_LOW+:ADD_POS_W]));
        wire mul_b64 = add_mul_sub_far_e4[ADD_EDGE_B64] |
            (add_mul_sub_in_e4[ADD_EDGE_B64] & (POS < add_mul_sub_low_e4[B64_LOW+:ADD_POS_W]));

        assign add_aln_bbelow_e4[bit_index] = aln_lcase |
            (add_edge_e4[ADD_EDGE_B128] & aln_b128) | (add_edge_e4[ADD_EDGE_B64] & aln_b64);
        assign add_mul_bbelow_e4[bit_index] = mul_lcase |
            (add_edge_e4[ADD_EDGE_B128] & mul_b128) | (add_edge_e4[ADD_EDGE_B64] & mul_b64);
      end
    end
  endgenerate

  wire [RDQ_WIN_DIG-1:0] add_aln_dat_e4 = add_aln_dbelow_e4[RDQ_WIN_DIG-1:0] &
      ~add_aln_dbelow_e4[RDQ_WIN_DIG:1];
  wire [RDQ_WIN_DIG-1:0] add_mul_dat_e4 = add_mul_dbelow_e4[RDQ_WIN_DIG-1:0] &
      ~add_mul_dbelow_e4[RDQ_WIN_DIG:1];
  wire [RDQ_WIN_W-1:0] add_aln_bat_e4 = add_aln_bbelow_e4[RDQ_WIN_W-1:0] &
      ~add_aln_bbelow_e4[RDQ_WIN_W:1];
  wire [RDQ_WIN_W-1:0] add_mul_bat_e4 = add_mul_bbelow_e4[RDQ_WIN_W-1:0] &
      ~add_mul_bbelow_e4[RDQ_WIN_W:1];

  // ---------------------------------------------------------------------------
  // Injection constant
  // ---------------------------------------------------------------------------
  // Half a unit at the round position (5 or 1), or a unit less one (nines or
  // ones) at and below it. X is zero there, so the constant is ORed in.
  wire [RDQ_WIN_W-1:0] add_aln_xi_e4;
  wire [RDQ_WIN_W-1:0] add_mul_xi_e4;

  generate
    for (bit_index = 0; bit_index < RDQ_WIN_W; bit_index = bit_index + 1) begin : g_inj
      localparam integer DIGIT_POS = bit_index / 4;
      localparam integer IN_DIGIT = bit_index & 3;
      localparam HALF_BIT = (IN_DIGIT == 0) || (IN_DIGIT == 2);
      localparam NINE_BIT = (IN_DIGIT == 0) || (IN_DIGIT == 3);

      wire aln_at = add_dec_e4 ? (HALF_BIT & add_aln_dat_e4[DIGIT_POS]) : add_aln_bat_e4[bit_index];
      wire aln_below = add_dec_e4 ? (NINE_BIT & add_aln_dbelow_e4[DIGIT_POS]) :
          add_aln_bbelow_e4[bit_index];
      wire mul_at = add_dec_e4 ? (HALF_BIT & add_mul_dat_e4[DIGIT_POS]) : add_mul_bat_e4[bit_index];
      wire mul_below = add_dec_e4 ? (NINE_BIT & add_mul_dbelow_e4[DIGIT_POS]) :
          add_mul_bbelow_e4[bit_index];

      assign add_aln_xi_e4[bit_index] = aln_x_e4[bit_index] | (add_aln_near_e4 & aln_at) |
          (add_aln_away_e4 & aln_below);
      assign add_mul_xi_e4[bit_index] = mul_carry_e4[bit_index] | (add_mul_near_e4 & mul_at) |
          (add_mul_away_e4 & mul_below);
    end
  endgenerate

  assign add_xi_e4 = mul_valid_e4 ? add_mul_xi_e4 : add_aln_xi_e4;

  // ---------------------------------------------------------------------------
  // Carry-in choice
  // ---------------------------------------------------------------------------
  // H1 is the candidate when a unit enters at position 0: the two's
  // complement one of an exact subtraction, the multiplier carry, or the
  // sticky part of an away-from-zero injection. A multiplier carry together
  // with that sticky unit would need two. The second is left out and the
  // rounder adds it back, because it sees no extra unit (add_cextra_e6 low).
  wire add_away_sticky_e4 = add_inj_away_e4 & add_sticky_e4;
  wire add_cin_e4 = add_sub_e4 ? (~add_sticky_e4 | add_inj_away_e4) :
      (add_cin_mul_e4 | add_away_sticky_e4);
  wire add_cextra_e4 = add_away_sticky_e4 & ~add_cin_mul_e4;

  // ---------------------------------------------------------------------------
  // Second operand, precorrected
  // ---------------------------------------------------------------------------
  // Decimal: +6 per digit for an addition. For a subtraction the inverted
  // digit 15 - y already equals the nines' complement plus 6.
  generate
    for (group = 0; group < RDQ_WIN_DIG; group = group + 1) begin : g_ypre
      wire [ADD_DIG_BITS-1:0] aln_digit = aln_y_e4[group*ADD_DIG_BITS+:ADD_DIG_BITS];
      wire [ADD_DIG_BITS-1:0] mul_digit = mul_sum_e4[group*ADD_DIG_BITS+:ADD_DIG_BITS];
      wire [ADD_DIG_BITS-1:0] aln_plus6 = aln_digit + 4'd6;
      wire [ADD_DIG_BITS-1:0] mul_plus6 = mul_digit + 4'd6;
      wire [ADD_DIG_BITS-1:0] aln_ys = aln_sub_e4 ? ~aln_digit :
          (add_dec_e4 ? aln_plus6 : aln_digit);
      wire [ADD_DIG_BITS-1:0] mul_ys = add_dec_e4 ? mul_plus6 : mul_digit;

      assign add_ys_e4[group*ADD_DIG_BITS+:ADD_DIG_BITS] = mul_valid_e4 ? mul_ys : aln_ys;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Generate and propagate
  // ---------------------------------------------------------------------------
  wire [RDQ_WIN_W-1:0] add_prop_e4 = add_xi_e4 ^ add_ys_e4;
  wire [RDQ_WIN_W-1:0] add_gen_e4 = add_xi_e4 & add_ys_e4;

  // The top generate bit of a digit only feeds its group generate
  wire [RDQ_WIN_DIG*(ADD_DIG_BITS-1)-1:0] add_gen_low_e4;

  generate
    for (group = 0; group < RDQ_WIN_DIG; group = group + 1) begin : g_grp
      wire [ADD_DIG_BITS-1:0] gen = add_gen_e4[group*ADD_DIG_BITS+:ADD_DIG_BITS];
      wire [ADD_DIG_BITS-1:0] prop = add_prop_e4[group*ADD_DIG_BITS+:ADD_DIG_BITS];

      assign add_grp_gen_e4[group] = gen[3] | (prop[3] & gen[2]) | (prop[3] & prop[2] & gen[1]) |
          (prop[3] & prop[2] & prop[1] & gen[0]);
      assign add_grp_prop_e4[group] = &prop;
      assign add_gen_low_e4[group*(ADD_DIG_BITS-1)+:ADD_DIG_BITS-1] = gen[ADD_DIG_BITS-2:0];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Leading-zero anticipation
  // ---------------------------------------------------------------------------
  wire [RDQ_WIN_W-1:0] add_lza_e4;

  rdq_add_lza #(
      .WIDTH(RDQ_WIN_W)
  ) u_lza (
      .lza_a  (add_xi_e4),
      .lza_b  (add_ys_e4),
      .lza_ind(add_lza_e4)
  );

  // ---------------------------------------------------------------------------
  // E4 to E5 register
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    add_prop_e5   <= add_prop_e4;
    add_gen_e5    <= add_gen_low_e4;
    add_lza_e5    <= add_lza_e4;
    add_rpos_e5   <= add_rpos_e4;
    add_exp_e5    <= add_exp_e4;
    add_pref_e5   <= add_pref_e4;
    add_spec_pay_e5 <= mul_valid_e4 ? mul_spec_pay_e4 : aln_spec_pay_e4;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_dec_e5        <= 1'b0;
      add_cin_e5        <= 1'b0;
      add_mode_e5       <= ADD_MODE_NONE;
      add_cextra_e5     <= 1'b0;
      add_sub_e5        <= 1'b0;
      add_near_e5       <= 1'b0;
      add_lmin_e5       <= 1'b0;
      add_sticky_e5     <= 1'b0;
      add_sign_e5       <= 1'b0;
      add_spec_e5       <= 1'b0;
      add_spec_class_e5 <= {ADD_CLS_W{1'b0}};
      add_spec_sign_e5  <= 1'b0;
      add_spec_flags_e5 <= {RDQ_FLAG_W{1'b0}};
    end else if (iss_valid_e4 | mul_valid_e4) begin
      add_dec_e5        <= add_dec_e4;
      add_cin_e5        <= add_cin_e4;
      add_mode_e5       <= add_mode_e4;
      add_cextra_e5     <= add_cextra_e4;
      add_sub_e5        <= add_sub_e4;
      add_near_e5       <= add_near_e4;
      add_lmin_e5       <= add_lmin_e4;
      add_sticky_e5     <= add_sticky_e4;
      add_sign_e5       <= add_sign_e4;
      add_spec_e5       <= mul_valid_e4 ? mul_spec_e4 : aln_spec_e4;
      add_spec_class_e5 <= mul_valid_e4 ? mul_spec_class_e4 : aln_spec_class_e4;
      add_spec_sign_e5  <= mul_valid_e4 ? mul_spec_sign_e4 : aln_spec_sign_e4;
      add_spec_flags_e5 <= mul_valid_e4 ? mul_spec_flags_e4 : aln_spec_flags_e4;
    end
  end

endmodule
