// ============================================================================
// rdq_bmul_xd2b.v : BCD coefficient to normalized binary
// ============================================================================
module rdq_bmul_xd2b (
    clk,
    xd2b_start,
    xd2b_step,
    xd2b_norm,
    xd2b_coef,
    xd2b_value,
    xd2b_sig,
    xd2b_lz
);
  `include "rdq_defs.vh"
  `include "rdq_xcv.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer XD2B_DIG_BITS = 4;
  localparam integer XD2B_COEF_W = RDQ_DIG34 * XD2B_DIG_BITS;
  localparam integer XD2B_VAL_W = 113;
  localparam integer XD2B_LZ_W = 7;
  localparam integer XD2B_GROUP_W = RDQ_XCV_D2B_DIG * XD2B_DIG_BITS;
  localparam integer XD2B_TOP_DIG = RDQ_DIG34 - (RDQ_XCV_D2B_STEPS - 1) * RDQ_XCV_D2B_DIG;
  localparam integer XD2B_TOP_W = XD2B_TOP_DIG * XD2B_DIG_BITS;
  localparam integer XD2B_REST_W = XD2B_COEF_W - XD2B_TOP_W;
  localparam integer XD2B_QUAD_W = 14;

  localparam [XD2B_QUAD_W-1:0] XD2B_TEN = 14'd10;
  localparam [XD2B_QUAD_W-1:0] XD2B_HUNDRED = 14'd100;
  localparam [XD2B_QUAD_W-1:0] XD2B_THOUSAND = 14'd1000;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire xd2b_start;
  input wire xd2b_step;
  input wire xd2b_norm;
  input wire [XD2B_COEF_W-1:0] xd2b_coef;

  output reg [XD2B_VAL_W-1:0] xd2b_value;
  output reg [XD2B_VAL_W-1:0] xd2b_sig;
  output reg [XD2B_LZ_W-1:0] xd2b_lz;

  // ---------------------------------------------------------------------------
  // Top group
  // ---------------------------------------------------------------------------
  wire [XD2B_QUAD_W-1:0] xd2b_top_tens = {10'd0, xd2b_coef[XD2B_COEF_W-1-:XD2B_DIG_BITS]};
  wire [XD2B_QUAD_W-1:0] xd2b_top_units = {10'd0, xd2b_coef[XD2B_REST_W+:XD2B_DIG_BITS]};
  wire [XD2B_QUAD_W-1:0] xd2b_top_value = xd2b_top_tens * XD2B_TEN + xd2b_top_units;

  // ---------------------------------------------------------------------------
  // Next group
  // ---------------------------------------------------------------------------
  reg [XD2B_REST_W-1:0] xd2b_digits;

  wire [XD2B_QUAD_W-1:0] xd2b_quad3 = {10'd0, xd2b_digits[XD2B_REST_W-1-:XD2B_DIG_BITS]};
  wire [XD2B_QUAD_W-1:0] xd2b_quad2 = {
    10'd0, xd2b_digits[XD2B_REST_W-1-XD2B_DIG_BITS-:XD2B_DIG_BITS]
  };
  wire [XD2B_QUAD_W-1:0] xd2b_quad1 = {
    10'd0, xd2b_digits[XD2B_REST_W-1-2*XD2B_DIG_BITS-:XD2B_DIG_BITS]
  };
  wire [XD2B_QUAD_W-1:0] xd2b_quad0 = {
    10'd0, xd2b_digits[XD2B_REST_W-1-3*XD2B_DIG_BITS-:XD2B_DIG_BITS]
  };
  wire [XD2B_QUAD_W-1:0] xd2b_quad_value = xd2b_quad3 * XD2B_THOUSAND +
      xd2b_quad2 * XD2B_HUNDRED + xd2b_quad1 * XD2B_TEN + xd2b_quad0;

  // ---------------------------------------------------------------------------
  // Value x 10^4 plus group
  // ---------------------------------------------------------------------------
  // 10^4 = 2^13 + 2^10 + 2^9 + 2^8 + 2^4. The bits shifted out are zero
  // because the value stays below 10^34 < 2^113.
  wire [XD2B_VAL_W-1:0] xd2b_next_value = {xd2b_value[XD2B_VAL_W-14:0], 13'd0} +
      {xd2b_value[XD2B_VAL_W-11:0], 10'd0} + {xd2b_value[XD2B_VAL_W-10:0], 9'd0} +
      {xd2b_value[XD2B_VAL_W-9:0], 8'd0} + {xd2b_value[XD2B_VAL_W-5:0], 4'd0} +
      {{(XD2B_VAL_W - XD2B_QUAD_W) {1'b0}}, xd2b_quad_value};

  // ---------------------------------------------------------------------------
  // Normalize
  // ---------------------------------------------------------------------------
  wire [XD2B_LZ_W-1:0] xd2b_lead_zeros;
  wire xd2b_zero;

  rdq_lzc #(
      .WIDTH  (XD2B_VAL_W),
      .COUNT_W(XD2B_LZ_W)
  ) u_lzc (
      .data (xd2b_value),
      .count(xd2b_lead_zeros),
      .zero (xd2b_zero)
  );

  wire [XD2B_VAL_W-1:0] xd2b_shifted = xd2b_value << xd2b_lead_zeros;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (xd2b_start) begin
      xd2b_value  <= {{(XD2B_VAL_W - XD2B_QUAD_W) {1'b0}}, xd2b_top_value};
      xd2b_digits <= xd2b_coef[XD2B_REST_W-1:0];
    end else if (xd2b_step) begin
      xd2b_value  <= xd2b_next_value;
      xd2b_digits <= {xd2b_digits[XD2B_REST_W-XD2B_GROUP_W-1:0], {XD2B_GROUP_W{1'b0}}};
    end
  end

  always @(posedge clk) begin
    if (xd2b_norm) begin
      xd2b_sig <= xd2b_zero ? {XD2B_VAL_W{1'b0}} : xd2b_shifted;
      xd2b_lz  <= xd2b_lead_zeros;
    end
  end

endmodule
