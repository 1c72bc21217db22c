// ============================================================================
// rdq_dmul_win.v : product resolve, window select and sticky
// ============================================================================
module rdq_dmul_win (
    win_acc_sum,
    win_acc_carry,
    win_low,
    win_shift,
    win_top,
    win_fine,
    win_digits,
    win_sticky,
    win_adjust
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // The product field holds the resolved high half, the low half and three
  // zero digits below them, so a shift of zero puts product digit 0 at window
  // position 2 and the extra output digit keeps one more digit below.
  localparam integer WIN_DIG_BITS = 4;
  localparam integer WIN_PAD_DIG = 3;
  localparam integer WIN_FIELD_DIG = 2 * RDQ_DIG34 + WIN_PAD_DIG;
  localparam integer WIN_FIELD_W = WIN_DIG_BITS * WIN_FIELD_DIG;
  localparam integer WIN_OUT_DIG = RDQ_WIN_DIG + 1;
  localparam integer WIN_OUT_W = WIN_DIG_BITS * WIN_OUT_DIG;
  localparam integer WIN_SH_W = 7;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire [RDQ_COEF_W-1:0] win_acc_sum;
  input wire [RDQ_DIG34-1:0] win_acc_carry;
  input wire [RDQ_COEF_W-1:0] win_low;
  input wire [WIN_SH_W-1:0] win_shift;
  input wire [WIN_SH_W-1:0] win_top;
  input wire win_fine;
  output wire [RDQ_WIN_W-1:0] win_digits;
  output wire win_sticky;
  output wire win_adjust;

  genvar digit;

  // ---------------------------------------------------------------------------
  // High half resolve
  // ---------------------------------------------------------------------------
  wire [RDQ_COEF_W-1:0] win_carry_digits;
  wire [RDQ_COEF_W-1:0] win_high;

  // The high half is below 10^34, so the adder never carries out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire win_cout;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (digit = 0; digit < RDQ_DIG34; digit = digit + 1) begin : g_carry
      assign win_carry_digits[digit*WIN_DIG_BITS+:WIN_DIG_BITS] = {3'b000, win_acc_carry[digit]};
    end
  endgenerate

  rdq_dmul_cpa #(
      .DIGITS(RDQ_DIG34)
  ) u_resolve (
      .cpa_a   (win_acc_sum),
      .cpa_b   (win_carry_digits),
      .cpa_sum (win_high),
      .cpa_cout(win_cout)
  );

  wire [  WIN_FIELD_W-1:0] win_field = {win_high, win_low, {(WIN_DIG_BITS * WIN_PAD_DIG) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Non-zero digits
  // ---------------------------------------------------------------------------
  wire [WIN_FIELD_DIG-1:0] win_nonzero;

  generate
    for (digit = 0; digit < WIN_FIELD_DIG; digit = digit + 1) begin : g_nonzero
      assign win_nonzero[digit] = |win_field[digit*WIN_DIG_BITS+:WIN_DIG_BITS];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Barrel levels, 1 to 64 digits
  // ---------------------------------------------------------------------------
  wire [WIN_FIELD_W-1:0] win_level[0:WIN_SH_W];

  assign win_level[0] = win_field;

  generate
    for (digit = 0; digit < WIN_SH_W; digit = digit + 1) begin : g_level
      assign win_level[digit+1] = win_shift[digit]
          ? (win_level[digit] >> (WIN_DIG_BITS << digit))
          : win_level[digit];
    end
  endgenerate

  wire [WIN_OUT_W-1:0] win_out = win_level[WIN_SH_W][WIN_OUT_W-1:0];

  // ---------------------------------------------------------------------------
  // Leading digit and sticky
  // ---------------------------------------------------------------------------
  // Both are decoded from amounts known since E2, so they run beside the
  // barrel. The product has one digit fewer than the operand digit counts
  // allow when its top field digit is zero, and the window then keeps one
  // more digit at the bottom.
  wire [WIN_FIELD_DIG-1:0] win_lost_mask = ~({WIN_FIELD_DIG{1'b1}} << win_shift);
  wire win_sticky_field = |(win_nonzero & win_lost_mask);
  // Padded to every index, so that no top position reads past the field.
  wire [(1 << WIN_SH_W)-1:0] win_nonzero_all = {
    {((1 << WIN_SH_W) - WIN_FIELD_DIG) {1'b0}}, win_nonzero
  };
  wire win_top_zero = ~win_nonzero_all[win_top];

  assign win_adjust = win_fine & win_top_zero;
  assign win_digits = win_adjust ? win_out[RDQ_WIN_W-1:0] : win_out[WIN_OUT_W-1:WIN_DIG_BITS];
  assign win_sticky = win_sticky_field | (~win_adjust & (|win_out[WIN_DIG_BITS-1:0]));

endmodule
