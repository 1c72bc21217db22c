// ============================================================================
// rdq_res_mul.v : product of two residues modulo 9 or 15
// ============================================================================

module rdq_res_mul (
    input  wire       res_dec,
    input  wire [3:0] res_a,
    input  wire [3:0] res_b,
    output wire [3:0] res_out
);

  // --------------------------------------------------------------------------
  // Modulo 15
  // --------------------------------------------------------------------------
  // The inputs may lie anywhere in 0 to 15. 16 is 1 modulo 15, so the two
  // halves of the product add with an end-around carry.
  wire [7:0] res_prod = res_a * res_b;
  wire [4:0] res_bin_sum = {1'b0, res_prod[7:4]} + {1'b0, res_prod[3:0]};
  wire [4:0] res_bin_eac = {1'b0, res_bin_sum[3:0]} + {4'd0, res_bin_sum[4]};
  wire [3:0] res_bin = (res_bin_eac[3:0] == 4'd15) ? 4'd0 : res_bin_eac[3:0];

  // --------------------------------------------------------------------------
  // Modulo 9
  // --------------------------------------------------------------------------
  // Both inputs are first brought below 9, so the product has 7 bits, whose
  // weights modulo 9 are 1, 2, 4, 8, 7, 5 and 1.
  wire [3:0] res_a9 = (res_a >= 4'd9) ? res_a - 4'd9 : res_a;
  wire [3:0] res_b9 = (res_b >= 4'd9) ? res_b - 4'd9 : res_b;
  wire [6:0] res_prod9 = res_a9 * res_b9;
  wire [4:0] res_dec_sum = {4'd0, res_prod9[0]} + {3'd0, res_prod9[1], 1'b0} +
      {2'd0, res_prod9[2], 2'b0} + {1'b0, res_prod9[3], 3'b0} + (res_prod9[4] ? 5'd7 : 5'd0) +
      (res_prod9[5] ? 5'd5 : 5'd0) + {4'd0, res_prod9[6]};
  wire [4:0] res_dec_mod = (res_dec_sum >= 5'd27) ? res_dec_sum - 5'd27 :
      (res_dec_sum >= 5'd18) ? res_dec_sum - 5'd18 :
      (res_dec_sum >= 5'd9) ? res_dec_sum - 5'd9 : res_dec_sum;

  assign res_out = res_dec ? res_dec_mod[3:0] : res_bin;

endmodule
