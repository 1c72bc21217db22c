// ============================================================================
// rdq_rnd.vh : widths and constants of the rounder
// ============================================================================
// Included inside the rounder's modules after rdq_defs.vh.

// ----------------------------------------------------------------------------
// Widths and encodings
// ----------------------------------------------------------------------------
localparam integer RND_POS_W = 8;
localparam integer RND_MODE_W = 2;
localparam integer RND_CLS_W = 3;
localparam integer RND_CNT_W = 8;
localparam integer RND_RCLS_W = 2;
localparam integer RND_DIG_BITS = 4;
localparam integer RND_SHAMT_W = 8;

// The window grows by one digit for the carry out of a decimal128 sum,
// whose top operand digit is the top window digit.
localparam integer RND_EXT_DIG = RDQ_WIN_DIG + 1;
localparam integer RND_EXT_W = RDQ_WIN_W + RND_DIG_BITS;

localparam [RND_MODE_W-1:0] RND_MODE_NEAR = 2'd1;
localparam [RND_MODE_W-1:0] RND_MODE_AWAY = 2'd2;

localparam [RND_RCLS_W-1:0] RND_ZERO = 2'd0;
localparam [RND_RCLS_W-1:0] RND_BELOW = 2'd1;
localparam [RND_RCLS_W-1:0] RND_HALF = 2'd2;
localparam [RND_RCLS_W-1:0] RND_ABOVE = 2'd3;

// ----------------------------------------------------------------------------
// Binary frame and exponent limits
// ----------------------------------------------------------------------------
// Significand bits 142 to 30 of a shifted window, which also hold the
// integer of a binary round to integral
localparam integer RND_BIN_LOW = 30;
localparam integer RND_BIN_TOP = RND_BIN_LOW + RDQ_BSIG_W - 1;
localparam integer RND_INT_W = RDQ_WIN_W - RND_BIN_LOW;
localparam integer RND_B128_TOFF_VALUE = RDQ_B128_BIAS + RDQ_BSIG_W - 1;
localparam [RDQ_EXP_W-1:0] RND_B128_TOFF = RND_B128_TOFF_VALUE[RDQ_EXP_W-1:0];
localparam integer RND_B128_EMAX_VALUE = RDQ_B128_EMAXB;
localparam [RDQ_EXP_W-1:0] RND_B128_EMAX = RND_B128_EMAX_VALUE[RDQ_EXP_W-1:0];
localparam integer RND_B128_INF_VALUE = RDQ_B128_EMAXB + 1;
localparam [RDQ_EXP_W-1:0] RND_B128_INF = RND_B128_INF_VALUE[RDQ_EXP_W-1:0];

// Binary64 from narrowing: exponents keep the binary128 bias, which
// differs from the binary64 one by 15 x 1024, so the field is the low 11
// bits with bit 10 inverted. Its largest finite value has the same low
// 11 bits as the binary128 one.
localparam integer RND_B64_SIG_W = 53;
localparam integer RND_B64_EMAX_VALUE = RDQ_B64_EMAXB + RDQ_B128_BIAS - RDQ_B64_BIAS;
localparam [RDQ_EXP_W-1:0] RND_B64_EMAX = RND_B64_EMAX_VALUE[RDQ_EXP_W-1:0];
localparam integer RND_B64_FLIP_BIT = 10;

// Result precisions
localparam integer RND_TOPS = 5;
localparam integer RND_TOP_D128 = 0;
localparam integer RND_TOP_D64 = 1;
localparam integer RND_TOP_D32 = 2;
localparam integer RND_TOP_B128 = 3;
localparam integer RND_TOP_B64 = 4;

// ----------------------------------------------------------------------------
// Decimal exponent limits
// ----------------------------------------------------------------------------
// As q
localparam integer RND_D128_QMAX_VALUE = RDQ_D128_QMAX;
localparam [RDQ_EXP_W-1:0] RND_D128_QMAX = RND_D128_QMAX_VALUE[RDQ_EXP_W-1:0];
localparam integer RND_D64_QMAX_VALUE = RDQ_D64_QMAX;
localparam [RDQ_EXP_W-1:0] RND_D64_QMAX = RND_D64_QMAX_VALUE[RDQ_EXP_W-1:0];
localparam integer RND_D128_QMIN_VALUE = -RDQ_D128_BIAS;
localparam [RDQ_EXP_W-1:0] RND_D128_QMIN = RND_D128_QMIN_VALUE[RDQ_EXP_W-1:0];
localparam integer RND_D64_QMIN_VALUE = -RDQ_D64_BIAS;
localparam [RDQ_EXP_W-1:0] RND_D64_QMIN = RND_D64_QMIN_VALUE[RDQ_EXP_W-1:0];
localparam integer RND_D32_QMAX_VALUE = RDQ_D32_QMAX;
localparam [RDQ_EXP_W-1:0] RND_D32_QMAX = RND_D32_QMAX_VALUE[RDQ_EXP_W-1:0];
localparam integer RND_D32_QMIN_VALUE = -RDQ_D32_BIAS;
localparam [RDQ_EXP_W-1:0] RND_D32_QMIN = RND_D32_QMIN_VALUE[RDQ_EXP_W-1:0];
localparam integer RND_D32_BIAS_VALUE = RDQ_D32_BIAS;
localparam [RDQ_EXP_W-1:0] RND_D32_BIAS = RND_D32_BIAS_VALUE[RDQ_EXP_W-1:0];
localparam integer RND_D128_BIAS_VALUE = RDQ_D128_BIAS;
localparam [RDQ_EXP_W-1:0] RND_D128_BIAS = RND_D128_BIAS_VALUE[RDQ_EXP_W-1:0];
localparam integer RND_D64_BIAS_VALUE = RDQ_D64_BIAS;
localparam [RDQ_EXP_W-1:0] RND_D64_BIAS = RND_D64_BIAS_VALUE[RDQ_EXP_W-1:0];

// Biased qmax
localparam integer RND_D128_QMAX_B_VALUE = RDQ_D128_QMAX + RDQ_D128_BIAS;
localparam integer RND_D64_QMAX_B_VALUE = RDQ_D64_QMAX + RDQ_D64_BIAS;
localparam [RDQ_EXP_W-1:0] RND_D128_QMAX_B = RND_D128_QMAX_B_VALUE[RDQ_EXP_W-1:0];
localparam [RDQ_EXP_W-1:0] RND_D64_QMAX_B = RND_D64_QMAX_B_VALUE[RDQ_EXP_W-1:0];
localparam integer RND_D32_QMAX_B_VALUE = RDQ_D32_QMAX + RDQ_D32_BIAS;
localparam [RDQ_EXP_W-1:0] RND_D32_QMAX_B = RND_D32_QMAX_B_VALUE[RDQ_EXP_W-1:0];

// Coefficient span above the round position
localparam integer RND_SPAN_D128_VALUE = RDQ_DIG34 - 1;
localparam integer RND_SPAN_D64_VALUE = RDQ_DIG16 - 1;
localparam integer RND_SPAN_B128_VALUE = RDQ_BSIG_W - 1;
localparam integer RND_SPAN_D32_VALUE = RDQ_DIG7 - 1;
localparam integer RND_SPAN_B64_VALUE = RND_B64_SIG_W - 1;
