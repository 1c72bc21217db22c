// ============================================================================
// rdq_pak.v : E8 result pack, DPD and binary
// ============================================================================

module rdq_pak (
    input  wire         rnd_sign_e8,
    input  wire [  2:0] rnd_class_e8,
    input  wire [135:0] rnd_coef_e8,
    input  wire [ 15:0] rnd_exp_e8,
    input  wire [  4:0] rnd_flags_e8,
    input  wire [  2:0] iss_format_e8,
    input  wire [  5:0] iss_opcode_e8,
    output reg  [127:0] pak_data_e8,
    output wire [  4:0] pak_flags_e8
);

  `include "rdq_defs.vh"

  // --------------------------------------------------------------------------
  // Field sizes
  // --------------------------------------------------------------------------
  localparam integer DECLETS = 11;
  localparam integer TRAIL_W = 10 * DECLETS;
  localparam integer D64_TRAIL_W = 50;
  localparam integer D32_TRAIL_W = 20;
  localparam integer CONT_W = 12;
  localparam integer D64_CONT_W = 8;
  localparam integer D32_CONT_W = 6;
  localparam integer B128_FRAC_W = 112;
  localparam integer B64_FRAC_W = 52;
  localparam integer HALF_W = 64;
  localparam integer WORD_W = 32;

  localparam [4:0] COMB_INF = 5'b11110;
  localparam [4:0] COMB_NAN = 5'b11111;
  localparam [14:0] B128_EXP_MAX = 15'h7fff;
  localparam [10:0] B64_EXP_MAX = 11'h7ff;
  localparam [127:0] B128_QNAN = {1'b0, B128_EXP_MAX, 1'b1, {(B128_FRAC_W - 1) {1'b0}}};
  localparam [63:0] B64_QNAN = {1'b0, B64_EXP_MAX, 1'b1, {(B64_FRAC_W - 1) {1'b0}}};

  // --------------------------------------------------------------------------
  // Result format
  // --------------------------------------------------------------------------
  // Conversions carry their source format down the pipeline, so the result
  // format is one step wider (CVTW) or narrower (CVTN) than iss_format_e8,
  // or the one that a conversion between the radixes names.
  reg [2:0] pak_format_e8;

  always @(*) begin
    case (iss_opcode_e8)
      RDQ_OP_CVTW:
      case (iss_format_e8)
        RDQ_FMT_D32: pak_format_e8 = RDQ_FMT_D64;
        RDQ_FMT_D64: pak_format_e8 = RDQ_FMT_D128;
        RDQ_FMT_B64: pak_format_e8 = RDQ_FMT_B128;
        default:     pak_format_e8 = iss_format_e8;
      endcase
      RDQ_OP_CVTN:
      case (iss_format_e8)
        RDQ_FMT_D64:  pak_format_e8 = RDQ_FMT_D32;
        RDQ_FMT_D128: pak_format_e8 = RDQ_FMT_D64;
        RDQ_FMT_B128: pak_format_e8 = RDQ_FMT_B64;
        default:      pak_format_e8 = iss_format_e8;
      endcase
      RDQ_OP_CVTD32: pak_format_e8 = RDQ_FMT_D32;
      RDQ_OP_CVTD64: pak_format_e8 = RDQ_FMT_D64;
      RDQ_OP_CVTD128: pak_format_e8 = RDQ_FMT_D128;
      RDQ_OP_CVTB64: pak_format_e8 = RDQ_FMT_B64;
      RDQ_OP_CVTB128: pak_format_e8 = RDQ_FMT_B128;
      default: pak_format_e8 = iss_format_e8;
    endcase
  end

  // --------------------------------------------------------------------------
  // Class decode
  // --------------------------------------------------------------------------
  // Signaling NaN is never a result class, so it is packed as quiet.
  wire pak_inf_e8 = (rnd_class_e8 == RDQ_CL_INF);
  wire pak_nan_e8 = (rnd_class_e8 == RDQ_CL_QNAN) | (rnd_class_e8 == RDQ_CL_SNAN);
  wire pak_spec_e8 = pak_inf_e8 | pak_nan_e8;

  // ==========================================================================
  // Decimal
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Trailing declets
  // --------------------------------------------------------------------------
  // Coefficient digits sit from digit 0 up in every format, so one row of
  // encoders serves all three. A NaN payload uses the same digits.
  wire [TRAIL_W-1:0] pak_declets_e8;

  genvar declet;
  generate
    for (declet = 0; declet < DECLETS; declet = declet + 1) begin : g_declet
      rdq_dpd_enc u_dpd_enc (
          .digits(rnd_coef_e8[12*declet+:12]),
          .declet(pak_declets_e8[10*declet+:10])
      );
    end
  endgenerate

  wire [TRAIL_W-1:0] pak_trail_e8 = pak_inf_e8 ? {TRAIL_W{1'b0}} : pak_declets_e8;

  // --------------------------------------------------------------------------
  // Combination field
  // --------------------------------------------------------------------------
  reg  [        3:0] pak_msd_e8;
  reg  [        1:0] pak_exp_top_e8;
  reg  [ CONT_W-1:0] pak_cont_e8;

  always @(*) begin
    case (pak_format_e8)
      RDQ_FMT_D32: begin
        pak_msd_e8     = rnd_coef_e8[4*RDQ_DIG7-1-:4];
        pak_exp_top_e8 = rnd_exp_e8[D32_CONT_W+1:D32_CONT_W];
        pak_cont_e8    = {{(CONT_W - D32_CONT_W) {1'b0}}, rnd_exp_e8[D32_CONT_W-1:0]};
      end
      RDQ_FMT_D64: begin
        pak_msd_e8     = rnd_coef_e8[4*RDQ_DIG16-1-:4];
        pak_exp_top_e8 = rnd_exp_e8[D64_CONT_W+1:D64_CONT_W];
        pak_cont_e8    = {{(CONT_W - D64_CONT_W) {1'b0}}, rnd_exp_e8[D64_CONT_W-1:0]};
      end
      default: begin
        pak_msd_e8     = rnd_coef_e8[4*RDQ_DIG34-1-:4];
        pak_exp_top_e8 = rnd_exp_e8[CONT_W+1:CONT_W];
        pak_cont_e8    = rnd_exp_e8[CONT_W-1:0];
      end
    endcase
  end

  reg [4:0] pak_comb_top_e8;

  always @(*) begin
    if (pak_inf_e8) pak_comb_top_e8 = COMB_INF;
    else if (pak_nan_e8) pak_comb_top_e8 = COMB_NAN;
    else if (pak_msd_e8[3]) pak_comb_top_e8 = {2'b11, pak_exp_top_e8, pak_msd_e8[0]};
    else pak_comb_top_e8 = {pak_exp_top_e8, pak_msd_e8[2:0]};
  end

  // Infinity and quiet NaN leave the exponent continuation zero
  wire [CONT_W-1:0] pak_comb_cont_e8 = pak_spec_e8 ? {CONT_W{1'b0}} : pak_cont_e8;

  // ==========================================================================
  // Binary
  // ==========================================================================
  wire [127:0] pak_b128_e8 =
      pak_nan_e8 ? B128_QNAN :
      pak_inf_e8 ? {rnd_sign_e8, B128_EXP_MAX, {B128_FRAC_W{1'b0}}} :
      {rnd_sign_e8, rnd_exp_e8[14:0], rnd_coef_e8[B128_FRAC_W-1:0]};

  wire [63:0] pak_b64_e8 =
      pak_nan_e8 ? B64_QNAN :
      pak_inf_e8 ? {rnd_sign_e8, B64_EXP_MAX, {B64_FRAC_W{1'b0}}} :
      {rnd_sign_e8, rnd_exp_e8[10:0], rnd_coef_e8[B64_FRAC_W-1:0]};

  // ==========================================================================
  // Result
  // ==========================================================================
  // Compare, class and sameQuantum codes arrive as a NaN payload
  localparam integer CODE_W = 4;

  wire pak_host_e8 = (iss_opcode_e8 == RDQ_OP_CMPQ) | (iss_opcode_e8 == RDQ_OP_CMPS) |
      (iss_opcode_e8 == RDQ_OP_CLASS) | (iss_opcode_e8 == RDQ_OP_SAMEQ);

  // --------------------------------------------------------------------------
  // Integer results
  // --------------------------------------------------------------------------
  // The rounded magnitude arrives as a binary integer in the coefficient. A
  // NaN, an infinity or a magnitude out of range saturates with invalid alone.
  localparam integer INT_W = 64;
  localparam integer MAG_W = 66;
  localparam [INT_W-1:0] S64_MAX = {1'b0, {(INT_W - 1) {1'b1}}};
  localparam [INT_W-1:0] S64_MIN = {1'b1, {(INT_W - 1) {1'b0}}};
  localparam [INT_W-1:0] U64_MAX = {INT_W{1'b1}};

  wire pak_cvtfs_e8 = iss_opcode_e8 == RDQ_OP_CVTFS;
  wire pak_cvtfu_e8 = iss_opcode_e8 == RDQ_OP_CVTFU;
  wire pak_int_e8 = pak_cvtfs_e8 | pak_cvtfu_e8;

  wire [MAG_W-1:0] pak_mag_e8 = rnd_coef_e8[MAG_W-1:0];
  wire pak_mag_zero_e8 = ~|pak_mag_e8;
  wire pak_s_pos_ok_e8 = ~|pak_mag_e8[MAG_W-1:INT_W-1];
  wire pak_s_neg_ok_e8 = ~|pak_mag_e8[MAG_W-1:INT_W] &
      (~pak_mag_e8[INT_W-1] | ~|pak_mag_e8[INT_W-2:0]);
  wire pak_u_pos_ok_e8 = ~|pak_mag_e8[MAG_W-1:INT_W];
  wire pak_in_range_e8 = ~pak_spec_e8 & (pak_cvtfs_e8 ?
      (rnd_sign_e8 ? pak_s_neg_ok_e8 : pak_s_pos_ok_e8) :
      (rnd_sign_e8 ? pak_mag_zero_e8 : pak_u_pos_ok_e8));

  wire [INT_W-1:0] pak_int_value_e8 = rnd_sign_e8 ? -pak_mag_e8[INT_W-1:0] : pak_mag_e8[INT_W-1:0];
  wire pak_int_low_e8 = rnd_sign_e8 & ~pak_nan_e8;
  wire [INT_W-1:0] pak_int_sat_e8 = pak_cvtfs_e8 ? (pak_int_low_e8 ? S64_MIN : S64_MAX) :
      (pak_int_low_e8 ? {INT_W{1'b0}} : U64_MAX);
  wire [INT_W-1:0] pak_int_out_e8 = pak_in_range_e8 ? pak_int_value_e8 : pak_int_sat_e8;

  always @(*) begin
    if (pak_host_e8) pak_data_e8 = {{(RDQ_DATA_W - CODE_W) {1'b0}}, rnd_coef_e8[CODE_W-1:0]};
    else if (pak_int_e8) pak_data_e8 = {{(RDQ_DATA_W - INT_W) {1'b0}}, pak_int_out_e8};
    else
      case (pak_format_e8)
        RDQ_FMT_D32:
        pak_data_e8 = {
          {(RDQ_DATA_W - WORD_W) {1'b0}},
          rnd_sign_e8,
          pak_comb_top_e8,
          pak_comb_cont_e8[D32_CONT_W-1:0],
          pak_trail_e8[D32_TRAIL_W-1:0]
        };
        RDQ_FMT_D64:
        pak_data_e8 = {
          {(RDQ_DATA_W - HALF_W) {1'b0}},
          rnd_sign_e8,
          pak_comb_top_e8,
          pak_comb_cont_e8[D64_CONT_W-1:0],
          pak_trail_e8[D64_TRAIL_W-1:0]
        };
        RDQ_FMT_B64: pak_data_e8 = {{(RDQ_DATA_W - HALF_W) {1'b0}}, pak_b64_e8};
        RDQ_FMT_B128: pak_data_e8 = pak_b128_e8;
        default: pak_data_e8 = {rnd_sign_e8, pak_comb_top_e8, pak_comb_cont_e8, pak_trail_e8};
      endcase
  end

  // RINT never signals inexact, and QUANT and RINTX never underflow
  wire pak_rint_e8 = iss_opcode_e8 == RDQ_OP_RINT;
  wire pak_quant_e8 = iss_opcode_e8 == RDQ_OP_QUANT;
  wire pak_no_uf_e8 = pak_quant_e8 | pak_rint_e8 | (iss_opcode_e8 == RDQ_OP_RINTX);

  wire [RDQ_FLAG_W-1:0] pak_int_flags_e8 = pak_in_range_e8 ? rnd_flags_e8 : (1 << RDQ_FLAG_NV);
  wire [RDQ_FLAG_W-1:0] pak_flags_in_e8 = pak_int_e8 ? pak_int_flags_e8 : rnd_flags_e8;

  assign pak_flags_e8 = {
    pak_flags_in_e8[RDQ_FLAG_NV:RDQ_FLAG_OF],
    pak_flags_in_e8[RDQ_FLAG_UF] & ~pak_no_uf_e8,
    pak_flags_in_e8[RDQ_FLAG_NX] & ~pak_rint_e8
  };

endmodule
