// ============================================================================
// rdq_bmul_csa.v : row of 3:2 counters
// ============================================================================
module rdq_bmul_csa #(
    parameter integer CSA_W = 8
) (
    csa_a,
    csa_b,
    csa_c,
    csa_sum,
    csa_carry
);
  input wire [CSA_W-1:0] csa_a;
  input wire [CSA_W-1:0] csa_b;
  input wire [CSA_W-1:0] csa_c;
  output wire [CSA_W-1:0] csa_sum;
  output wire [CSA_W-1:0] csa_carry;

  // The caller sizes the row so that no carry leaves its top bit
  wire [CSA_W-2:0] csa_low_a = csa_a[CSA_W-2:0];
  wire [CSA_W-2:0] csa_low_b = csa_b[CSA_W-2:0];
  wire [CSA_W-2:0] csa_low_c = csa_c[CSA_W-2:0];
  wire [CSA_W-2:0] csa_major = (csa_low_a & csa_low_b) | (csa_low_a & csa_low_c) |
      (csa_low_b & csa_low_c);

  assign csa_sum   = csa_a ^ csa_b ^ csa_c;
  assign csa_carry = {csa_major, 1'b0};

endmodule
