// ============================================================================
// rdq_add_e5.v : digit correction and normalize count, E5
// ============================================================================
module rdq_add_e5 (
    clk,
    rst_n,
    add_carry0_e5,
    add_carry1_e5,
    add_cout0_e5,
    add_cout1_e5,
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
    add_spec_flags_e5,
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
    add_spec_flags_e6
);
  `include "rdq_defs.vh"
  `include "rdq_add.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire [RDQ_WIN_DIG-1:0] add_carry0_e5;
  input wire [RDQ_WIN_DIG-1:0] add_carry1_e5;
  input wire add_cout0_e5;
  input wire add_cout1_e5;

  input wire [RDQ_WIN_W-1:0] add_prop_e5;
  input wire [RDQ_WIN_DIG*(ADD_DIG_BITS-1)-1:0] add_gen_e5;
  input wire [RDQ_WIN_W-1:0] add_lza_e5;
  input wire add_dec_e5;
  input wire add_cin_e5;
  input wire [ADD_MODE_W-1:0] add_mode_e5;
  input wire add_cextra_e5;
  input wire add_sub_e5;
  input wire add_near_e5;
  input wire [ADD_POS_W-1:0] add_rpos_e5;
  input wire add_lmin_e5;
  input wire add_sticky_e5;
  input wire add_sign_e5;
  input wire [RDQ_EXP_W-1:0] add_exp_e5;
  input wire [RDQ_EXP_W-1:0] add_pref_e5;
  input wire add_spec_e5;
  input wire [ADD_CLS_W-1:0] add_spec_class_e5;
  input wire add_spec_sign_e5;
  input wire [RDQ_COEF_W-1:0] add_spec_pay_e5;
  input wire [RDQ_FLAG_W-1:0] add_spec_flags_e5;

  output reg [RDQ_WIN_W-1:0] add_h0_e6;
  output reg [RDQ_WIN_W-1:0] add_h1_e6;
  output reg [RDQ_WIN_W-1:0] add_hc_e6;
  output reg add_cout_e6;
  output reg add_cout1_e6;
  output reg add_cin_e6;
  output reg [ADD_MODE_W-1:0] add_mode_e6;
  output reg add_cextra_e6;
  output reg add_sub_e6;
  output reg add_near_e6;
  output reg [ADD_POS_W-1:0] add_rpos_e6;
  output reg add_lmin_e6;
  output reg [ADD_POS_W-1:0] add_nsh_e6;
  output reg [ADD_CNT_W-1:0] add_ncnt_e6;
  output reg add_nlim_e6;
  output reg add_sticky_e6;
  output reg add_sign_e6;
  output reg [RDQ_EXP_W-1:0] add_exp_e6;
  output reg [RDQ_EXP_W-1:0] add_pref_e6;
  output reg add_spec_e6;
  output reg [ADD_CLS_W-1:0] add_spec_class_e6;
  output reg add_spec_sign_e6;
  output reg [RDQ_COEF_W-1:0] add_spec_pay_e6;
  output reg [RDQ_FLAG_W-1:0] add_spec_flags_e6;

  genvar group;

  // ---------------------------------------------------------------------------
  // Sums and digit correction
  // ---------------------------------------------------------------------------
  wire [  RDQ_WIN_W-1:0] add_h0_e5;
  wire [  RDQ_WIN_W-1:0] add_h1_e5;
  wire [  RDQ_WIN_W-1:0] add_hc_e5;
  wire [RDQ_WIN_DIG-1:0] add_dout0_e5 = {add_cout0_e5, add_carry0_e5[RDQ_WIN_DIG-1:1]};
  wire [RDQ_WIN_DIG-1:0] add_dout1_e5 = {add_cout1_e5, add_carry1_e5[RDQ_WIN_DIG-1:1]};

  generate
    for (group = 0; group < RDQ_WIN_DIG; group = group + 1) begin : g_sum
      wire [ADD_DIG_BITS-2:0] gen = add_gen_e5[group*(ADD_DIG_BITS-1)+:ADD_DIG_BITS-1];
      wire [ADD_DIG_BITS-1:0] prop = add_prop_e5[group*ADD_DIG_BITS+:ADD_DIG_BITS];
      wire cin0 = add_carry0_e5[group];
      wire cin1 = add_carry1_e5[group];

      // Carries inside the digit
      wire [ADD_DIG_BITS-1:0] bits0 = {
        gen[2] | (prop[2] & gen[1]) | (prop[2] & prop[1] & gen[0]) |
            (prop[2] & prop[1] & prop[0] & cin0),
        gen[1] | (prop[1] & gen[0]) | (prop[1] & prop[0] & cin0),
        gen[0] | (prop[0] & cin0),
        cin0
      };
      wire [ADD_DIG_BITS-1:0] bits1 = {
        gen[2] | (prop[2] & gen[1]) | (prop[2] & prop[1] & gen[0]) |
            (prop[2] & prop[1] & prop[0] & cin1),
        gen[1] | (prop[1] & gen[0]) | (prop[1] & prop[0] & cin1),
        gen[0] | (prop[0] & cin1),
        cin1
      };
      wire [ADD_DIG_BITS-1:0] sum0 = prop ^ bits0;
      wire [ADD_DIG_BITS-1:0] sum1 = prop ^ bits1;

      // -6 where the digit did not carry, and the nines' complement of H0
      wire [ADD_DIG_BITS-1:0] fix0 = sum0 + 4'd10;
      wire [ADD_DIG_BITS-1:0] fix1 = sum1 + 4'd10;
      wire [ADD_DIG_BITS-1:0] comp = ~sum0;
      wire [ADD_DIG_BITS-1:0] comp_fix = comp + 4'd10;

      assign add_h0_e5[group*ADD_DIG_BITS+:ADD_DIG_BITS] =
          (add_dec_e5 & ~add_dout0_e5[group]) ? fix0 : sum0;
      assign add_h1_e5[group*ADD_DIG_BITS+:ADD_DIG_BITS] =
          (add_dec_e5 & ~add_dout1_e5[group]) ? fix1 : sum1;
      assign add_hc_e5[group*ADD_DIG_BITS+:ADD_DIG_BITS] =
          (add_dec_e5 & add_dout0_e5[group]) ? comp_fix : comp;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Normalize shift for the near path
  // ---------------------------------------------------------------------------
  // The anticipated count is exact or one short. It is moved into the
  // 113-bit frame above the round position and limited so the exponent does
  // not go below the subnormal one.
  wire [ADD_CNT_W-1:0] add_lzc_e5;
  wire add_lza_zero_e5;

  rdq_lzc #(
      .WIDTH  (RDQ_WIN_W),
      .COUNT_W(ADD_CNT_W)
  ) u_lzc (
      .data (add_lza_e5),
      .count(add_lzc_e5),
      .zero (add_lza_zero_e5)
  );

  wire signed [ADD_WIDE_W-1:0] add_exp_wide_e5 = {{2{add_exp_e5[RDQ_EXP_W-1]}}, add_exp_e5};
  wire signed [ADD_WIDE_W-1:0] add_rpos_wide_e5 = {{(ADD_WIDE_W - ADD_POS_W) {1'b0}}, add_rpos_e5};
  wire signed [ADD_WIDE_W-1:0] add_lzc_wide_e5 = {{(ADD_WIDE_W - ADD_CNT_W) {1'b0}}, add_lzc_e5};

  wire signed [ADD_WIDE_W-1:0] add_frame_lz_e5 = add_lzc_wide_e5 + add_rpos_wide_e5 - ADD_FRAME_GAP;
  wire signed [ADD_WIDE_W-1:0] add_limit_e5 = add_exp_wide_e5 + add_rpos_wide_e5 +
      ADD_B128_TOFF - 18'sd1;
  wire signed [ADD_WIDE_W-1:0] add_limit_sat_e5 = (add_limit_e5 < ADD_ZERO) ? ADD_ZERO :
      (add_limit_e5 > ADD_CNT_MAX) ? ADD_CNT_MAX : add_limit_e5;
  wire signed [ADD_WIDE_W-1:0] add_frame_sat_e5 = (add_frame_lz_e5 < ADD_ZERO) ? ADD_ZERO :
      add_frame_lz_e5;
  wire add_nlim_e5 = (add_frame_sat_e5 >= add_limit_sat_e5) | add_lza_zero_e5;
  wire [ADD_CNT_W-1:0] add_ncnt_e5 = add_nlim_e5 ? add_limit_sat_e5[ADD_CNT_W-1:0] :
      add_frame_sat_e5[ADD_CNT_W-1:0];
  wire [ADD_POS_W-1:0] add_nsh_e5 = add_ncnt_e5 + ADD_BIN_LADD[ADD_POS_W-1:0] - add_rpos_e5;

  // ---------------------------------------------------------------------------
  // E5 to E6 register
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    add_h0_e6       <= add_h0_e5;
    add_h1_e6       <= add_h1_e5;
    add_hc_e6       <= add_hc_e5;
    add_rpos_e6     <= add_rpos_e5;
    add_nsh_e6      <= add_nsh_e5;
    add_ncnt_e6     <= add_ncnt_e5;
    add_exp_e6      <= add_exp_e5;
    add_pref_e6     <= add_pref_e5;
    add_spec_pay_e6 <= add_spec_pay_e5;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_cout_e6       <= 1'b0;
      add_cout1_e6      <= 1'b0;
      add_cin_e6        <= 1'b0;
      add_mode_e6       <= ADD_MODE_NONE;
      add_cextra_e6     <= 1'b0;
      add_sub_e6        <= 1'b0;
      add_near_e6       <= 1'b0;
      add_lmin_e6       <= 1'b0;
      add_nlim_e6       <= 1'b0;
      add_sticky_e6     <= 1'b0;
      add_sign_e6       <= 1'b0;
      add_spec_e6       <= 1'b0;
      add_spec_class_e6 <= {ADD_CLS_W{1'b0}};
      add_spec_sign_e6  <= 1'b0;
      add_spec_flags_e6 <= {RDQ_FLAG_W{1'b0}};
    end else begin
      add_cout_e6       <= add_cout0_e5;
      add_cout1_e6      <= add_cout1_e5;
      add_cin_e6        <= add_cin_e5;
      add_mode_e6       <= add_mode_e5;
      add_cextra_e6     <= add_cextra_e5;
      add_sub_e6        <= add_sub_e5;
      add_near_e6       <= add_near_e5 & ~add_dec_e5;
      add_lmin_e6       <= add_lmin_e5;
      add_nlim_e6       <= add_nlim_e5;
      add_sticky_e6     <= add_sticky_e5;
      add_sign_e6       <= add_sign_e5;
      add_spec_e6       <= add_spec_e5;
      add_spec_class_e6 <= add_spec_class_e5;
      add_spec_sign_e6  <= add_spec_sign_e5;
      add_spec_flags_e6 <= add_spec_flags_e5;
    end
  end

endmodule
