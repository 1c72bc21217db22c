// ============================================================================
// rdq_add_lza.v : leading-zero anticipator indicator string
// ============================================================================
module rdq_add_lza (
    lza_a,
    lza_b,
    lza_ind
);

  parameter integer WIDTH = 144;

  // B is the second operand as it enters the adder (already inverted for a
  // subtraction). The leading one of the indicator sits at the leading one
  // of |A - B| or one position above it, for either sign of the difference.
  input wire [WIDTH-1:0] lza_a;
  input wire [WIDTH-1:0] lza_b;
  output wire [WIDTH-1:0] lza_ind;

  wire [WIDTH-1:0] lza_g = lza_a & lza_b;
  wire [WIDTH-1:0] lza_z = ~(lza_a | lza_b);

  // Neighbours, with a zero-like position below bit 0 and above the top
  wire [WIDTH-1:0] lza_t_up = {1'b0, lza_a[WIDTH-1:1] ^ lza_b[WIDTH-1:1]};
  wire [WIDTH-1:0] lza_g_dn = {lza_g[WIDTH-2:0], 1'b0};
  wire [WIDTH-1:0] lza_z_dn = {lza_z[WIDTH-2:0], 1'b1};

  assign lza_ind = (lza_t_up & ((lza_g & ~lza_z_dn) | (lza_z & ~lza_g_dn))) |
      (~lza_t_up & ((lza_z & ~lza_z_dn) | (lza_g & ~lza_g_dn)));

endmodule
