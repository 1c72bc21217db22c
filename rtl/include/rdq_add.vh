// ============================================================================
// rdq_add.vh : widths and round positions of the compound adder
// ============================================================================
// Included inside the adder's modules after rdq_defs.vh.

// ----------------------------------------------------------------------------
// Widths and modes
// ----------------------------------------------------------------------------
localparam integer ADD_DIG_BITS = 4;
localparam integer ADD_POS_W = 8;
localparam integer ADD_MODE_W = 2;
localparam integer ADD_CLS_W = 3;
localparam integer ADD_CNT_W = 8;
localparam integer ADD_WIDE_W = RDQ_EXP_W + 2;

// Injection modes
localparam [ADD_MODE_W-1:0] ADD_MODE_NONE = 2'd0;
localparam [ADD_MODE_W-1:0] ADD_MODE_NEAR = 2'd1;
localparam [ADD_MODE_W-1:0] ADD_MODE_AWAY = 2'd2;

// ----------------------------------------------------------------------------
// Round positions
// ----------------------------------------------------------------------------
// Round positions of the predicted (lower) result, in digits or bits
localparam signed [ADD_WIDE_W-1:0] ADD_DEC_LADD = 2;
localparam signed [ADD_WIDE_W-1:0] ADD_DEC_LSUB = 1;
localparam signed [ADD_WIDE_W-1:0] ADD_BIN_LADD = 30;
localparam signed [ADD_WIDE_W-1:0] ADD_BIN_LSUB = 29;
localparam integer ADD_DEC_LTOP_VALUE = RDQ_WIN_DIG - 1;
localparam signed [ADD_WIDE_W-1:0] ADD_DEC_LTOP = ADD_DEC_LTOP_VALUE[ADD_WIDE_W-1:0];
localparam integer ADD_BIN_LTOP_VALUE = RDQ_WIN_W - 1;
localparam signed [ADD_WIDE_W-1:0] ADD_BIN_LTOP = ADD_BIN_LTOP_VALUE[ADD_WIDE_W-1:0];

// Lowest coefficient position of a subnormal, as an exponent of its last
// digit or bit: qmin for decimal, emin - 112 for binary128
localparam integer ADD_D128_QMIN_VALUE = -RDQ_D128_BIAS;
localparam integer ADD_D64_QMIN_VALUE = -RDQ_D64_BIAS;
localparam integer ADD_B128_LMIN_VALUE = 1 - RDQ_B128_BIAS - (RDQ_BSIG_W - 1);
localparam integer ADD_D32_QMIN_VALUE = -RDQ_D32_BIAS;

// Narrowing to binary64 sits 60 bits lower in the window than its exponent
// says (see rdq_aln), so its edge is lowered by the same amount.
localparam integer ADD_B64_SIG_BITS = 53;
localparam integer ADD_NARROW_BSH = RDQ_BSIG_W - ADD_B64_SIG_BITS;
localparam integer ADD_B64_LMIN_VALUE = 1 - RDQ_B64_BIAS - (ADD_B64_SIG_BITS - 1) - ADD_NARROW_BSH;

// Subnormal edges, one group per result format
localparam integer ADD_EDGES = 5;
localparam integer ADD_EDGE_B128 = 0;
localparam integer ADD_EDGE_D128 = 1;
localparam integer ADD_EDGE_D64 = 2;
localparam integer ADD_EDGE_D32 = 3;
localparam integer ADD_EDGE_B64 = 4;

// ----------------------------------------------------------------------------
// Normalize count
// ----------------------------------------------------------------------------
localparam integer ADD_FRAME_GAP_VALUE = RDQ_WIN_W - RDQ_BSIG_W;
localparam signed [ADD_WIDE_W-1:0] ADD_FRAME_GAP = ADD_FRAME_GAP_VALUE[ADD_WIDE_W-1:0];
localparam signed [ADD_WIDE_W-1:0] ADD_CNT_MAX = 255;
localparam signed [ADD_WIDE_W-1:0] ADD_ZERO = 0;

// Biased exponent of a significand whose last bit has exponent zero
localparam integer ADD_B128_TOFF_VALUE = RDQ_B128_BIAS + RDQ_BSIG_W - 1;
localparam signed [ADD_WIDE_W-1:0] ADD_B128_TOFF = ADD_B128_TOFF_VALUE[ADD_WIDE_W-1:0];
