// ============================================================================
// rdq_bmul_lza.v : leading-digit indicator of the addend fold
// ============================================================================
module rdq_bmul_lza #(
    parameter integer LZA_W = 343
) (
    lza_a,
    lza_b,
    lza_mark
);
  input wire [LZA_W-1:0] lza_a;
  input wire [LZA_W-1:0] lza_b;
  output wire [LZA_W-2:0] lza_mark;

  // ---------------------------------------------------------------------------
  // Propagate, generate and kill
  // ---------------------------------------------------------------------------
  wire [LZA_W-2:0] lza_t_up = lza_a[LZA_W-1:1] ^ lza_b[LZA_W-1:1];
  wire [LZA_W-2:0] lza_g_here = lza_a[LZA_W-2:0] & lza_b[LZA_W-2:0];
  wire [LZA_W-2:0] lza_z_here = ~(lza_a[LZA_W-2:0] | lza_b[LZA_W-2:0]);

  // ---------------------------------------------------------------------------
  // Indicator
  // ---------------------------------------------------------------------------
  // The top mark lies on the leading digit of the two's complement sum or
  // one position above it, for either sign of the sum.
  wire [LZA_W-2:0] lza_g_down = {lza_g_here[LZA_W-3:0], 1'b0};
  wire [LZA_W-2:0] lza_z_down = {lza_z_here[LZA_W-3:0], 1'b1};

  assign lza_mark = (lza_t_up & ((lza_g_here & ~lza_z_down) | (lza_z_here & ~lza_g_down))) |
      (~lza_t_up & ((lza_z_here & ~lza_z_down) | (lza_g_here & ~lza_g_down)));

endmodule
