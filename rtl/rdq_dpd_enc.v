// ============================================================================
// rdq_dpd_enc.v : three BCD digits to canonical DPD declet
// ============================================================================

module rdq_dpd_enc (
    input  wire [11:0] digits,
    output reg  [ 9:0] declet
);

  // Digit bits named abcd efgh ijkm, most significant digit first
  wire bit_a = digits[11];
  wire bit_b = digits[10];
  wire bit_c = digits[9];
  wire bit_d = digits[8];
  wire bit_e = digits[7];
  wire bit_f = digits[6];
  wire bit_g = digits[5];
  wire bit_h = digits[4];
  wire bit_i = digits[3];
  wire bit_j = digits[2];
  wire bit_k = digits[1];
  wire bit_m = digits[0];

  // Encode by large-digit pattern aei
  // Only bit 3 of each digit decides the row, so digit codes 10 to 15 encode
  // as 8 or 9 with their low bit and never produce a non-canonical declet.
  always @(*) begin
    case ({
      bit_a, bit_e, bit_i
    })
      3'b000:  declet = {bit_b, bit_c, bit_d, bit_f, bit_g, bit_h, 1'b0, bit_j, bit_k, bit_m};
      3'b001:  declet = {bit_b, bit_c, bit_d, bit_f, bit_g, bit_h, 3'b100, bit_m};
      3'b010:  declet = {bit_b, bit_c, bit_d, bit_j, bit_k, bit_h, 3'b101, bit_m};
      3'b011:  declet = {bit_b, bit_c, bit_d, 2'b10, bit_h, 3'b111, bit_m};
      3'b100:  declet = {bit_j, bit_k, bit_d, bit_f, bit_g, bit_h, 3'b110, bit_m};
      3'b101:  declet = {bit_f, bit_g, bit_d, 2'b01, bit_h, 3'b111, bit_m};
      3'b110:  declet = {bit_j, bit_k, bit_d, 2'b00, bit_h, 3'b111, bit_m};
      default: declet = {2'b00, bit_d, 2'b11, bit_h, 3'b111, bit_m};
    endcase
  end

endmodule
