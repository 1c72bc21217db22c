// ============================================================================
// rdq_aln_shr.v : window right shift by bits with sticky
// ============================================================================
module rdq_aln_shr (
    win_e3,
    bits_e3,
    shifted_e3,
    sticky_e3
);
  `include "rdq_defs.vh"

  localparam integer ALN_BSH_W = 8;

  input wire [RDQ_WIN_W-1:0] win_e3;
  input wire [ALN_BSH_W-1:0] bits_e3;
  output wire [RDQ_WIN_W-1:0] shifted_e3;
  output wire sticky_e3;

  // ---------------------------------------------------------------------------
  // Barrel levels, 1 to 128 bits
  // ---------------------------------------------------------------------------
  wire [RDQ_WIN_W-1:0] aln_level_e3[0:ALN_BSH_W];

  assign aln_level_e3[0] = win_e3;

  genvar level;
  generate
    for (level = 0; level < ALN_BSH_W; level = level + 1) begin : g_level
      assign aln_level_e3[level+1] = bits_e3[level]
          ? (aln_level_e3[level] >> (1 << level))
          : aln_level_e3[level];
    end
  endgenerate

  assign shifted_e3 = aln_level_e3[ALN_BSH_W];

  // ---------------------------------------------------------------------------
  // Sticky
  // ---------------------------------------------------------------------------
  // The mask of the bits below the shift amount is decoded from the amount
  // alone, so sticky runs beside the barrel instead of after it.
  wire [RDQ_WIN_W-1:0] aln_lost_mask_e3 = ~({RDQ_WIN_W{1'b1}} << bits_e3);

  assign sticky_e3 = |(win_e3 & aln_lost_mask_e3);

endmodule
