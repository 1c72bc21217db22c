// ============================================================================
// rdq_lzc_dig.v : leading zero BCD digit counter
// ============================================================================

module rdq_lzc_dig #(
    parameter integer DIGITS  = 34,
    parameter integer COUNT_W = 6
) (
    input  wire [4*DIGITS-1:0] digits,
    output wire [ COUNT_W-1:0] count,
    output wire                zero
);

  // Nonzero digit flags, most significant digit in the top bit
  wire [DIGITS-1:0] lzc_dig_nonzero;

  genvar digit;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      assign lzc_dig_nonzero[digit] = |digits[4*digit+:4];
    end
  endgenerate

  rdq_lzc #(
      .WIDTH  (DIGITS),
      .COUNT_W(COUNT_W)
  ) u_lzc (
      .data (lzc_dig_nonzero),
      .count(count),
      .zero (zero)
  );

endmodule
