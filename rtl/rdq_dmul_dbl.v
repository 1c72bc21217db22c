// ============================================================================
// rdq_dmul_dbl.v : carry-free BCD doubling
// ============================================================================
module rdq_dmul_dbl (
    dbl_in,
    dbl_out
);

  // ---------------------------------------------------------------------------
  // Size
  // ---------------------------------------------------------------------------
  parameter integer DIGITS = 35;

  localparam integer DBL_DIG_BITS = 4;
  localparam integer DBL_W = DBL_DIG_BITS * DIGITS;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  // The top input digit must be below 5, so the result fits the same width.
  input wire [DBL_W-1:0] dbl_in;
  output wire [DBL_W-1:0] dbl_out;

  genvar digit;

  // ---------------------------------------------------------------------------
  // Digits
  // ---------------------------------------------------------------------------
  // Twice a digit is 10 c + r with r even, so the carry from below fills the
  // low bit of r and never ripples on. A digit of 5 or more keeps v - 5,
  // which is v + 3 in three bits.
  wire [DIGITS-1:0] dbl_carry;

  assign dbl_carry[0] = 1'b0;

  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [DBL_DIG_BITS-1:0] value = dbl_in[digit*DBL_DIG_BITS+:DBL_DIG_BITS];
      wire high = value >= 4'd5;
      wire [2:0] rest = value[2:0] + (high ? 3'd3 : 3'd0);

      if (digit < DIGITS - 1) begin : g_carry
        assign dbl_carry[digit+1] = high;
      end

      assign dbl_out[digit*DBL_DIG_BITS+:DBL_DIG_BITS] = {rest[2:0], dbl_carry[digit]};
    end
  endgenerate

endmodule
