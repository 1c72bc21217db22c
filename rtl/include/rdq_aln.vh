// ============================================================================
// rdq_aln.vh : widths and window placement of the swap and align unit
// ============================================================================
// Included inside the unit's modules after rdq_defs.vh.

// ----------------------------------------------------------------------------
// Widths
// ----------------------------------------------------------------------------
localparam integer ALN_CLS_W = 3;
localparam integer ALN_RSH_W = 8;
localparam integer ALN_DSH_W = 6;
localparam integer ALN_BSH_W = 8;
localparam integer ALN_DIF_W = RDQ_EXP_W + 2;
localparam integer ALN_DIG_BITS = 4;
localparam integer ALN_CODE_W = 4;
localparam integer ALN_LOGB_W = 13;
localparam integer ALN_LOGB_DIG = 4;
localparam integer ALN_INT_W = 64;

// ----------------------------------------------------------------------------
// Window placement
// ----------------------------------------------------------------------------
// Decimal digit 0 goes to window position 2, above guard and round.
localparam integer ALN_DEC_LOW = 2;
localparam integer ALN_DEC_PAD = ALN_DEC_LOW * ALN_DIG_BITS;

// Binary128 significand spans window bits 142 to 30.
localparam integer ALN_BIN_PAD = 30;
localparam integer ALN_BIN_TOP = ALN_BIN_PAD + RDQ_BSIG_W - 1;

// Exponent of window position 0 relative to the biased operand exponent
localparam integer ALN_OFF_D64 = RDQ_D64_BIAS + ALN_DEC_LOW;
localparam integer ALN_OFF_D128 = RDQ_D128_BIAS + ALN_DEC_LOW;
localparam integer ALN_OFF_B128 = RDQ_B128_BIAS + ALN_BIN_TOP;

// ----------------------------------------------------------------------------
// Exponent limits
// ----------------------------------------------------------------------------
// Scale count limits and the lowest window exponent of a scaled operand,
// which keeps the subnormal round position inside the window
localparam integer ALN_D64_SCALE = 2 * (RDQ_D64_EMAX + RDQ_DIG16);
localparam integer ALN_D128_SCALE = 2 * (RDQ_D128_EMAX + RDQ_DIG34);
localparam integer ALN_FLOOR_GAP = RDQ_WIN_DIG - 1 - ALN_DEC_LOW;
localparam integer ALN_D32_FLOOR = -RDQ_D32_BIAS - ALN_FLOOR_GAP;
localparam integer ALN_D64_FLOOR = -RDQ_D64_BIAS - ALN_FLOOR_GAP;
localparam integer ALN_D128_FLOOR = -RDQ_D128_BIAS - ALN_FLOOR_GAP;
