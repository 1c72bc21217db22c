// ============================================================================
// rdq_aln_shl.v : window left shift by decimal digits
// ============================================================================
module rdq_aln_shl (
    win_e3,
    digits_e3,
    shifted_e3
);
  `include "rdq_defs.vh"

  localparam integer ALN_DIG_BITS = 4;
  localparam integer ALN_DSH_W = 6;

  input wire [RDQ_WIN_W-1:0] win_e3;
  input wire [ALN_DSH_W-1:0] digits_e3;
  output wire [RDQ_WIN_W-1:0] shifted_e3;

  // ---------------------------------------------------------------------------
  // Barrel levels, 1 to 32 digits
  // ---------------------------------------------------------------------------
  wire [RDQ_WIN_W-1:0] aln_level_e3[0:ALN_DSH_W];

  assign aln_level_e3[0] = win_e3;

  genvar level;
  generate
    for (level = 0; level < ALN_DSH_W; level = level + 1) begin : g_level
      assign aln_level_e3[level+1] = digits_e3[level]
          ? (aln_level_e3[level] << (ALN_DIG_BITS << level))
          : aln_level_e3[level];
    end
  endgenerate

  assign shifted_e3 = aln_level_e3[ALN_DSH_W];

endmodule
