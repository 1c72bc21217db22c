// ============================================================================
// rdq_dmul_mult.v : multiplicand multiples one to nine
// ============================================================================
module rdq_dmul_mult (
    mult_x,
    mult_x1,
    mult_x2,
    mult_x3,
    mult_x4,
    mult_x5,
    mult_x6,
    mult_x7,
    mult_x8,
    mult_x9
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
  output wire [MULT_W-1:0] mult_x3;
  output wire [MULT_W-1:0] mult_x4;
  output wire [MULT_W-1:0] mult_x5;
  output wire [MULT_W-1:0] mult_x6;
  output wire [MULT_W-1:0] mult_x7;
  output wire [MULT_W-1:0] mult_x8;
  output wire [MULT_W-1:0] mult_x9;

  genvar digit;

  // ---------------------------------------------------------------------------
  // Carry-free multiples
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

  // ---------------------------------------------------------------------------
  // Multiples that need a carry-propagate add
  // ---------------------------------------------------------------------------
  // Nine times a 34-digit coefficient still fits 35 digits, so no carry
  // leaves these adders. Nine is taken as 5 + 4 rather than 8 + 1 to keep
  // the third doubling off the adder inputs.
  /* verilator lint_off UNUSEDSIGNAL */
  wire mult_cout3;
  wire mult_cout6;
  wire mult_cout7;
  wire mult_cout9;
  /* verilator lint_on UNUSEDSIGNAL */

  rdq_dmul_cpa #(
      .DIGITS(MULT_DIGITS)
  ) u_add3 (
      .cpa_a   (mult_x2),
      .cpa_b   (mult_x1),
      .cpa_sum (mult_x3),
      .cpa_cout(mult_cout3)
  );

  rdq_dmul_cpa #(
      .DIGITS(MULT_DIGITS)
  ) u_add6 (
      .cpa_a   (mult_x4),
      .cpa_b   (mult_x2),
      .cpa_sum (mult_x6),
      .cpa_cout(mult_cout6)
  );

  rdq_dmul_cpa #(
      .DIGITS(MULT_DIGITS)
  ) u_add7 (
      .cpa_a   (mult_x5),
      .cpa_b   (mult_x2),
      .cpa_sum (mult_x7),
      .cpa_cout(mult_cout7)
  );

  rdq_dmul_cpa #(
      .DIGITS(MULT_DIGITS)
  ) u_add9 (
      .cpa_a   (mult_x5),
      .cpa_b   (mult_x4),
      .cpa_sum (mult_x9),
      .cpa_cout(mult_cout9)
  );

endmodule
