// ============================================================================
// rdq_dmul_mult.v : carry-free multiplicand multiples
// ============================================================================
module rdq_dmul_mult (
    mult_x,
    mult_x1,
    mult_x2,
    mult_x4,
    mult_x5,
    mult_x8
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer MULT_DIG_BITS = 4;
  localparam integer MULT_DIGITS = RDQ_DIG34 + 1;
  localparam integer MULT_W = MULT_DIG_BITS * MULT_DIGITS;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire [RDQ_COEF_W-1:0] mult_x;
  output wire [MULT_W-1:0] mult_x1;
  output wire [MULT_W-1:0] mult_x2;
  output wire [MULT_W-1:0] mult_x4;
  output wire [MULT_W-1:0] mult_x5;
  output wire [MULT_W-1:0] mult_x8;

  genvar digit;

  // ---------------------------------------------------------------------------
  // Doublings
  // ---------------------------------------------------------------------------
  assign mult_x1 = {{MULT_DIG_BITS{1'b0}}, mult_x};

  rdq_dmul_dbl #(
      .DIGITS(MULT_DIGITS)
  ) u_dbl2 (
      .dbl_in (mult_x1),
      .dbl_out(mult_x2)
  );

  rdq_dmul_dbl #(
      .DIGITS(MULT_DIGITS)
  ) u_dbl4 (
      .dbl_in (mult_x2),
      .dbl_out(mult_x4)
  );

  rdq_dmul_dbl #(
      .DIGITS(MULT_DIGITS)
  ) u_dbl8 (
      .dbl_in (mult_x4),
      .dbl_out(mult_x8)
  );

  // ---------------------------------------------------------------------------
  // Five times
  // ---------------------------------------------------------------------------
  // Five times a digit is 10 h + 5 (odd digit) or 10 h, with h at most 4,
  // so each result digit takes h from the digit below and never carries.
  generate
    for (digit = 0; digit < MULT_DIGITS; digit = digit + 1) begin : g_five
      wire odd = mult_x1[digit*MULT_DIG_BITS];
      wire [MULT_DIG_BITS-1:0] half_below;

      if (digit == 0) begin : g_low
        assign half_below = {MULT_DIG_BITS{1'b0}};
      end else begin : g_upper
        assign half_below = {1'b0, mult_x1[(digit-1)*MULT_DIG_BITS+1+:MULT_DIG_BITS-1]};
      end

      assign mult_x5[digit*MULT_DIG_BITS+:MULT_DIG_BITS] = odd ? half_below + 4'd5 : half_below;
    end
  endgenerate

endmodule
