// ============================================================================
// rdq_defs.vh : encodings, widths and latencies shared by all units
// ============================================================================
// Included inside a module body. Every name is a localparam, so the file can
// be included by any number of modules without a guard.

// ----------------------------------------------------------------------------
// Port field widths
// ----------------------------------------------------------------------------
localparam integer RDQ_OPC_W      = 6;
localparam integer RDQ_FMT_W      = 3;
localparam integer RDQ_RM_W       = 3;
localparam integer RDQ_REG_W      = 5;
localparam integer RDQ_TAG_W      = 8;
localparam integer RDQ_HOST_W     = 64;
localparam integer RDQ_DATA_W     = 128;
localparam integer RDQ_FLAG_W     = 5;
localparam integer RDQ_CAUSE_W    = 4;
localparam integer RDQ_MTAG_W     = 3;
localparam integer RDQ_MSIZE_W    = 2;
localparam integer RDQ_ADDR_W     = 64;

// ----------------------------------------------------------------------------
// Structure sizes
// ----------------------------------------------------------------------------
localparam integer RDQ_NREG       = 32;
localparam integer RDQ_IQ_DEPTH   = 2;
localparam integer RDQ_CB_DEPTH   = 16;
localparam integer RDQ_CB_IDX_W   = 4;
localparam integer RDQ_RQ_DEPTH   = 64;
localparam integer RDQ_RQ_IDX_W   = 6;
localparam integer RDQ_LQ_DEPTH   = 8;
localparam integer RDQ_SQ_DEPTH   = 8;
localparam integer RDQ_SQ_IDX_W   = 3;

// ----------------------------------------------------------------------------
// Opcodes
// ----------------------------------------------------------------------------
// Pipeline arithmetic
localparam [5:0] RDQ_OP_ADD       = 6'h00;
localparam [5:0] RDQ_OP_SUB       = 6'h01;
localparam [5:0] RDQ_OP_CMPQ      = 6'h02;
localparam [5:0] RDQ_OP_CMPS      = 6'h03;
localparam [5:0] RDQ_OP_MIN       = 6'h04;
localparam [5:0] RDQ_OP_MAX       = 6'h05;
localparam [5:0] RDQ_OP_QUANT     = 6'h06;
localparam [5:0] RDQ_OP_SAMEQ     = 6'h07;
localparam [5:0] RDQ_OP_RINT      = 6'h08;
localparam [5:0] RDQ_OP_RINTX     = 6'h09;
localparam [5:0] RDQ_OP_SCALEB    = 6'h0A;
localparam [5:0] RDQ_OP_LOGB      = 6'h0B;
localparam [5:0] RDQ_OP_CLASS     = 6'h0C;
localparam [5:0] RDQ_OP_NEG       = 6'h0D;
localparam [5:0] RDQ_OP_ABS       = 6'h0E;
localparam [5:0] RDQ_OP_CPSGN     = 6'h0F;

// Multiplier and divide engine
localparam [5:0] RDQ_OP_MUL       = 6'h10;
localparam [5:0] RDQ_OP_FMA       = 6'h11;
localparam [5:0] RDQ_OP_DIV       = 6'h12;
localparam [5:0] RDQ_OP_SQRT      = 6'h13;

// Conversions
localparam [5:0] RDQ_OP_CVTW      = 6'h18;
localparam [5:0] RDQ_OP_CVTN      = 6'h19;
localparam [5:0] RDQ_OP_CVTSF     = 6'h1A;
localparam [5:0] RDQ_OP_CVTUF     = 6'h1B;
localparam [5:0] RDQ_OP_CVTFS     = 6'h1C;
localparam [5:0] RDQ_OP_CVTFU     = 6'h1D;

// Conversions between the radixes, named by the destination format. The
// format field names the source.
localparam [5:0] RDQ_OP_CVTD32    = 6'h14;
localparam [5:0] RDQ_OP_CVTD64    = 6'h15;
localparam [5:0] RDQ_OP_CVTD128   = 6'h16;
localparam [5:0] RDQ_OP_CVTB64    = 6'h1E;
localparam [5:0] RDQ_OP_CVTB128   = 6'h1F;

// Moves, memory and control
localparam [5:0] RDQ_OP_MVHL      = 6'h20;
localparam [5:0] RDQ_OP_MVHH      = 6'h21;
localparam [5:0] RDQ_OP_MVRL      = 6'h22;
localparam [5:0] RDQ_OP_MVRH      = 6'h23;
localparam [5:0] RDQ_OP_LD        = 6'h28;
localparam [5:0] RDQ_OP_ST        = 6'h29;
localparam [5:0] RDQ_OP_RDCR      = 6'h30;
localparam [5:0] RDQ_OP_WRCR      = 6'h31;

// ----------------------------------------------------------------------------
// Formats
// ----------------------------------------------------------------------------
localparam [2:0] RDQ_FMT_D32      = 3'd0;
localparam [2:0] RDQ_FMT_D64      = 3'd1;
localparam [2:0] RDQ_FMT_D128     = 3'd2;
localparam [2:0] RDQ_FMT_B64      = 3'd3;
localparam [2:0] RDQ_FMT_B128     = 3'd4;

// ----------------------------------------------------------------------------
// Rounding attributes
// ----------------------------------------------------------------------------
localparam [2:0] RDQ_RM_RNE       = 3'd0;
localparam [2:0] RDQ_RM_RTZ       = 3'd1;
localparam [2:0] RDQ_RM_RUP       = 3'd2;
localparam [2:0] RDQ_RM_RDN       = 3'd3;
localparam [2:0] RDQ_RM_RNA       = 3'd4;
localparam [2:0] RDQ_RM_DYN       = 3'd7;

// ----------------------------------------------------------------------------
// IEEE flags, in flag vector bit order
// ----------------------------------------------------------------------------
localparam integer RDQ_FLAG_NX    = 0;
localparam integer RDQ_FLAG_UF    = 1;
localparam integer RDQ_FLAG_OF    = 2;
localparam integer RDQ_FLAG_DZ    = 3;
localparam integer RDQ_FLAG_NV    = 4;

// ----------------------------------------------------------------------------
// Trap causes
// ----------------------------------------------------------------------------
localparam [3:0] RDQ_CAUSE_NONE   = 4'd0;
localparam [3:0] RDQ_CAUSE_NV     = 4'd1;
localparam [3:0] RDQ_CAUSE_DZ     = 4'd2;
localparam [3:0] RDQ_CAUSE_OF     = 4'd3;
localparam [3:0] RDQ_CAUSE_UF     = 4'd4;
localparam [3:0] RDQ_CAUSE_NX     = 4'd5;
localparam [3:0] RDQ_CAUSE_ILL    = 4'd6;
localparam [3:0] RDQ_CAUSE_LDERR  = 4'd7;
localparam [3:0] RDQ_CAUSE_CHK    = 4'd8;
localparam [3:0] RDQ_CAUSE_PAR    = 4'd9;

// ----------------------------------------------------------------------------
// Error detection
// ----------------------------------------------------------------------------
// Register values carry one even-parity bit per 32-bit word, word 0 lowest.
localparam integer RDQ_WORD_W     = 32;
localparam integer RDQ_PAR_W      = 4;

// Checks, as bits of the mask that a CHK report carries in retire_host
localparam integer RDQ_CHK_W      = 9;
localparam integer RDQ_CHK_ADD    = 0;
localparam integer RDQ_CHK_BMUL   = 1;
localparam integer RDQ_CHK_BFMA   = 2;
localparam integer RDQ_CHK_BCVT   = 3;
localparam integer RDQ_CHK_DMUL   = 4;
localparam integer RDQ_CHK_DFMA   = 5;
localparam integer RDQ_CHK_DDIV   = 6;
localparam integer RDQ_CHK_BDIV   = 7;
localparam integer RDQ_CHK_STORE  = 8;

// Parity sources, as bits of the mask that a PAR report carries
localparam integer RDQ_PSRC_W     = 4;
localparam integer RDQ_PSRC_S0    = 0;
localparam integer RDQ_PSRC_S1    = 1;
localparam integer RDQ_PSRC_S2    = 2;
localparam integer RDQ_PSRC_ENTRY = 3;

// ----------------------------------------------------------------------------
// Control register fields
// ----------------------------------------------------------------------------
localparam integer RDQ_CR_EN_LO   = 0;
localparam integer RDQ_CR_EN_HI   = 4;
localparam integer RDQ_CR_FL_LO   = 8;
localparam integer RDQ_CR_FL_HI   = 12;
localparam integer RDQ_CR_RM_LO   = 16;
localparam integer RDQ_CR_RM_HI   = 18;

// ----------------------------------------------------------------------------
// Result codes on the retire host data
// ----------------------------------------------------------------------------
localparam [1:0] RDQ_CMP_EQ       = 2'd0;
localparam [1:0] RDQ_CMP_LT       = 2'd1;
localparam [1:0] RDQ_CMP_GT       = 2'd2;
localparam [1:0] RDQ_CMP_UN       = 2'd3;

localparam [3:0] RDQ_CLS_SNAN     = 4'd0;
localparam [3:0] RDQ_CLS_QNAN     = 4'd1;
localparam [3:0] RDQ_CLS_NINF     = 4'd2;
localparam [3:0] RDQ_CLS_NNORM    = 4'd3;
localparam [3:0] RDQ_CLS_NSUB     = 4'd4;
localparam [3:0] RDQ_CLS_NZERO    = 4'd5;
localparam [3:0] RDQ_CLS_PZERO    = 4'd6;
localparam [3:0] RDQ_CLS_PSUB     = 4'd7;
localparam [3:0] RDQ_CLS_PNORM    = 4'd8;
localparam [3:0] RDQ_CLS_PINF     = 4'd9;

// ----------------------------------------------------------------------------
// Memory request sizes
// ----------------------------------------------------------------------------
localparam [1:0] RDQ_MSIZE_4      = 2'd0;
localparam [1:0] RDQ_MSIZE_8      = 2'd1;
localparam [1:0] RDQ_MSIZE_16     = 2'd2;

// ----------------------------------------------------------------------------
// Latencies, IS cycle to dependent IS cycle
// ----------------------------------------------------------------------------
localparam integer RDQ_LAT_PIPE   = 8;
localparam integer RDQ_LAT_BMUL   = 13;
localparam integer RDQ_II_BMUL    = 7;
localparam integer RDQ_LAT_FMA    = 16;
localparam integer RDQ_LAT_DMUL16 = 24;
localparam integer RDQ_LAT_DMUL34 = 42;
localparam integer RDQ_LAT_DCVT   = 13;
localparam integer RDQ_LAT_DDIV16 = 28;
localparam integer RDQ_LAT_DDIV34 = 48;
localparam integer RDQ_LAT_BDIV   = 66;
localparam integer RDQ_LAT_CVDB   = 42;
localparam integer RDQ_LAT_CVBD   = 46;
localparam integer RDQ_LAT_DFMA16 = 28;
localparam integer RDQ_LAT_DFMA34 = 46;
localparam integer RDQ_LAT_DSQRT16 = 28;
localparam integer RDQ_LAT_DSQRT34 = 48;

// Engine offsets k, IS cycle to E4 cycle. Issue reserves the E4 slot
// from the same table, so a change here moves both sides together.
localparam integer RDQ_K_BMUL     = 9;
localparam integer RDQ_K_FMA      = 12;
localparam integer RDQ_K_DMUL16   = 20;
localparam integer RDQ_K_DMUL34   = 38;
localparam integer RDQ_K_DCVT     = 9;
localparam integer RDQ_K_CVDB     = 38;
localparam integer RDQ_K_CVBD     = 42;
localparam integer RDQ_K_DFMA16   = 24;
localparam integer RDQ_K_DFMA34   = 42;

// The divide engine hands its quotient to E4 the same way, so its result
// leaves E8 at the class latency.
localparam integer RDQ_K_DDIV16   = 24;
localparam integer RDQ_K_DDIV34   = 44;
localparam integer RDQ_K_DSQRT16  = 24;
localparam integer RDQ_K_DSQRT34  = 44;
localparam integer RDQ_K_BDIV     = 62;
localparam integer RDQ_K_MAX      = 62;

// ----------------------------------------------------------------------------
// Datapath widths
// ----------------------------------------------------------------------------
localparam integer RDQ_DIG34      = 34;
localparam integer RDQ_DIG16      = 16;
localparam integer RDQ_DIG7       = 7;
localparam integer RDQ_COEF_W     = 136;
localparam integer RDQ_WIN_W      = 144;
localparam integer RDQ_WIN_DIG    = 36;
localparam integer RDQ_EXP_W      = 16;
localparam integer RDQ_BSIG_W     = 113;
localparam integer RDQ_LZC_W      = 8;

// Decimal exponent limits, as the exponent q of the integer coefficient
localparam integer RDQ_D128_BIAS  = 6176;
localparam integer RDQ_D128_QMAX  = 6111;
localparam integer RDQ_D128_EMAX  = 6144;
localparam integer RDQ_D64_BIAS   = 398;
localparam integer RDQ_D64_QMAX   = 369;
localparam integer RDQ_D64_EMAX   = 384;
localparam integer RDQ_D32_BIAS   = 101;
localparam integer RDQ_D32_QMAX   = 90;
localparam integer RDQ_D32_EMAX   = 96;

// Binary exponent limits
localparam integer RDQ_B128_BIAS  = 16383;
localparam integer RDQ_B128_EMAXB = 32766;
localparam integer RDQ_B64_BIAS   = 1023;
localparam integer RDQ_B64_EMAXB  = 2046;

// ----------------------------------------------------------------------------
// Operand classes from unpack
// ----------------------------------------------------------------------------
localparam [2:0] RDQ_CL_ZERO      = 3'd0;
localparam [2:0] RDQ_CL_SUB       = 3'd1;
localparam [2:0] RDQ_CL_NORM      = 3'd2;
localparam [2:0] RDQ_CL_INF       = 3'd3;
localparam [2:0] RDQ_CL_QNAN      = 3'd4;
localparam [2:0] RDQ_CL_SNAN      = 3'd5;
