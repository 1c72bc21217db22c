// ============================================================================
// rdq_xcv.vh : radix conversion widths and table ranges
// ============================================================================
// Included inside a module body, next to rdq_defs.vh.

// ----------------------------------------------------------------------------
// Power-of-five table
// ----------------------------------------------------------------------------
// 5^j = 5^(64a) x 5^b for j = 64a + b, 0 <= b < 64, j in [-6176, 6111]
localparam integer RDQ_XCV_W        = 256;
localparam integer RDQ_XCV_P5_W     = 147;
localparam integer RDQ_XCV_BSTEP    = 64;
localparam integer RDQ_XCV_AMIN     = -97;
localparam integer RDQ_XCV_ROWS     = 193;
localparam integer RDQ_XCV_ROW_W    = 8;
localparam integer RDQ_XCV_POW_W    = 6;
localparam integer RDQ_XCV_FEXP_W   = 16;
localparam integer RDQ_XCV_PSH_W    = 8;

// ----------------------------------------------------------------------------
// Datapath
// ----------------------------------------------------------------------------
localparam integer RDQ_XCV_ITERS    = 23;
localparam integer RDQ_XCV_D2B_DIG  = 4;
localparam integer RDQ_XCV_D2B_STEPS = 9;
localparam integer RDQ_XCV_INT_W    = 118;
localparam integer RDQ_XCV_B2D_BITS = 11;
localparam integer RDQ_XCV_B2D_STEPS = 11;
