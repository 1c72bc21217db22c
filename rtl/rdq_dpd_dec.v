// ============================================================================
// rdq_dpd_dec.v : DPD declet to three BCD digits
// ============================================================================

module rdq_dpd_dec (
    input  wire [ 9:0] declet,
    output reg  [11:0] digits
);

  // Declet bits named p q r s t u v w x y from bit 9 down to bit 0, as in the
  // IEEE 754-2008 decode table.
  wire bit_p = declet[9];
  wire bit_q = declet[8];
  wire bit_r = declet[7];
  wire bit_s = declet[6];
  wire bit_t = declet[5];
  wire bit_u = declet[4];
  wire bit_v = declet[3];
  wire bit_w = declet[2];
  wire bit_x = declet[1];
  wire bit_y = declet[0];

  // Decode table rows
  // The 24 non-canonical declets fall in the last row (vwx = 111, st = 11),
  // where p and q are ignored, so they read as 8 or 9 in every digit.
  always @(*) begin
    casez ({
      bit_v, bit_w, bit_x, bit_s, bit_t
    })
      5'b0????:
      digits = {1'b0, bit_p, bit_q, bit_r, 1'b0, bit_s, bit_t, bit_u, 1'b0, bit_w, bit_x, bit_y};
      5'b100??: digits = {1'b0, bit_p, bit_q, bit_r, 1'b0, bit_s, bit_t, bit_u, 3'b100, bit_y};
      5'b101??: digits = {1'b0, bit_p, bit_q, bit_r, 3'b100, bit_u, 1'b0, bit_s, bit_t, bit_y};
      5'b110??: digits = {3'b100, bit_r, 1'b0, bit_s, bit_t, bit_u, 1'b0, bit_p, bit_q, bit_y};
      5'b11100: digits = {3'b100, bit_r, 3'b100, bit_u, 1'b0, bit_p, bit_q, bit_y};
      5'b11101: digits = {3'b100, bit_r, 1'b0, bit_p, bit_q, bit_u, 3'b100, bit_y};
      5'b11110: digits = {1'b0, bit_p, bit_q, bit_r, 3'b100, bit_u, 3'b100, bit_y};
      default: digits = {3'b100, bit_r, 3'b100, bit_u, 3'b100, bit_y};
    endcase
  end

endmodule
