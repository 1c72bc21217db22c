// ============================================================================
// rdq_bmul_xcv.v : conversions between the decimal and binary formats
// ============================================================================
module rdq_bmul_xcv (
    clk,
    rst_n,
    iss_flush,
    xcv_take_e2,
    xcv_opcode_e2,
    xcv_format_e2,
    xcv_sign_e2,
    xcv_class_e2,
    xcv_coef_e2,
    xcv_exp_e2,
    xcv_nsig_e2,
    xcv_nexp_e2,
    xcv_arr_low,
    xcv_arr_high,
    xcv_iter,
    xcv_clear,
    xcv_mcand_load,
    xcv_mcand,
    xcv_chunk,
    xcv_chunk_prev,
    xcv_done,
    xcv_win,
    xcv_sticky,
    xcv_cin,
    xcv_sign,
    xcv_exp,
    xcv_spec,
    xcv_spec_class,
    xcv_spec_sign,
    xcv_spec_flags,
    xcv_mcand_held,
    xcv_chk_e6
);
  `include "rdq_defs.vh"
  `include "rdq_xcv.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer XCV_CLS_W = 3;
  localparam integer XCV_STEP = 18;
  localparam integer XCV_HIGH_W = 102;
  localparam integer XCV_LOW_W = 152;
  localparam integer XCV_CNT_W = 6;
  localparam integer XCV_WIDE_W = 18;
  localparam integer XCV_POS_W = 8;
  localparam integer XCV_FINE_W = 3;
  localparam integer XCV_LZ_W = 7;
  localparam integer XCV_B64_SIG_W = 53;
  localparam integer XCV_B64_PAD = RDQ_BSIG_W - XCV_B64_SIG_W;

  // ---------------------------------------------------------------------------
  // Schedule, in cycles after E2
  // ---------------------------------------------------------------------------
  // Both directions read the table in cycle 1. Binary to decimal steps the
  // serial multiplier at once and ends with the conversion to BCD and the
  // strip of an exact result. Decimal to binary converts the coefficient
  // first, so its multiplier steps wait for the normalize. Each schedule
  // ends in cycle k - 3, the cycle before the operation's E4 slot.
  localparam integer XCV_C_TAB = 1;
  localparam integer XCV_C_SH = 2;
  localparam integer XCV_BD_STEP0 = 2;
  localparam integer XCV_BD_ITER0 = XCV_BD_STEP0 + 1;
  localparam integer XCV_BD_LAST = XCV_BD_ITER0 + RDQ_XCV_ITERS - 1;
  localparam integer XCV_BD_ALIGN = XCV_BD_LAST + 1;
  localparam integer XCV_BD_B2D = XCV_BD_ALIGN + 1;
  localparam integer XCV_BD_STRIP = XCV_BD_B2D + RDQ_XCV_B2D_STEPS;
  localparam integer XCV_BD_DONE = XCV_BD_STRIP + 1;
  localparam integer XCV_DB_NORM = RDQ_XCV_D2B_STEPS;
  localparam integer XCV_DB_STEP0 = XCV_DB_NORM + 1;
  localparam integer XCV_DB_ITER0 = XCV_DB_STEP0 + 1;
  localparam integer XCV_DB_LAST = XCV_DB_ITER0 + RDQ_XCV_ITERS - 1;
  localparam integer XCV_DB_WIN = XCV_DB_LAST + 1;
  localparam integer XCV_DB_DONE = XCV_DB_WIN + 1;

  localparam [XCV_CNT_W-1:0] XCV_N_ONE = 1;
  localparam [XCV_CNT_W-1:0] XCV_N_TAB = XCV_C_TAB[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_SH = XCV_C_SH[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_BD_STEP0 = XCV_BD_STEP0[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_BD_ITER0 = XCV_BD_ITER0[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_BD_LAST = XCV_BD_LAST[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_BD_ALIGN = XCV_BD_ALIGN[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_BD_STRIP = XCV_BD_STRIP[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_BD_B2D = XCV_BD_B2D[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_BD_DONE = XCV_BD_DONE[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_DB_NORM = XCV_DB_NORM[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_DB_STEP0 = XCV_DB_STEP0[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_DB_ITER0 = XCV_DB_ITER0[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_DB_LAST = XCV_DB_LAST[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_DB_WIN = XCV_DB_WIN[XCV_CNT_W-1:0];
  localparam [XCV_CNT_W-1:0] XCV_N_DB_DONE = XCV_DB_DONE[XCV_CNT_W-1:0];

  // ---------------------------------------------------------------------------
  // Exponent constants
  // ---------------------------------------------------------------------------
  // floor(e x log10 2) is (e x 20201781) >> 26 for every e from -16496 to
  // 16383, as checked against exact arithmetic.
  localparam integer XCV_DPROD_W = 42;
  localparam integer XCV_DSHIFT = 26;
  localparam signed [XCV_DPROD_W-1:0] XCV_LOG2 = 42'sd20201781;

  // The index works on j + 6208 = j + 97 x 64, which is never negative, so
  // its row and power are plain bit fields. For a binary source
  // j + 6208 = P - d + 6208 = floor((c - nexp x 20201781) / 2^26) with
  // c = bias x 20201781 + (P + 6209) x 2^26 - 1, one multiply-add.
  localparam integer XCV_JOFF_VALUE = -RDQ_XCV_AMIN * RDQ_XCV_BSTEP;
  localparam integer XCV_J_W = 14;
  localparam [RDQ_EXP_W-1:0] XCV_JOFF = XCV_JOFF_VALUE[RDQ_EXP_W-1:0];
  localparam integer XCV_PJ34_VALUE = RDQ_DIG34 + 1 + XCV_JOFF_VALUE;
  localparam integer XCV_PJ16_VALUE = RDQ_DIG16 + 1 + XCV_JOFF_VALUE;
  localparam integer XCV_PJ7_VALUE = RDQ_DIG7 + 1 + XCV_JOFF_VALUE;
  localparam signed [XCV_DPROD_W-1:0] XCV_PJ34 = {
    {(XCV_DPROD_W - 32) {1'b0}}, XCV_PJ34_VALUE[31:0]
  };
  localparam signed [XCV_DPROD_W-1:0] XCV_PJ16 = {
    {(XCV_DPROD_W - 32) {1'b0}}, XCV_PJ16_VALUE[31:0]
  };
  localparam signed [XCV_DPROD_W-1:0] XCV_PJ7 = {{(XCV_DPROD_W - 32) {1'b0}}, XCV_PJ7_VALUE[31:0]};
  localparam signed [XCV_DPROD_W-1:0] XCV_BIAS128 = {
    {(XCV_DPROD_W - 32) {1'b0}}, RDQ_B128_BIAS[31:0]
  };
  localparam signed [XCV_DPROD_W-1:0] XCV_BIAS64 = {
    {(XCV_DPROD_W - 32) {1'b0}}, RDQ_B64_BIAS[31:0]
  };
  localparam signed [XCV_DPROD_W-1:0] XCV_C128_34 = XCV_LOG2 * XCV_BIAS128 + (XCV_PJ34 << XCV_DSHIFT) - 1;
  localparam signed [XCV_DPROD_W-1:0] XCV_C128_16 = XCV_LOG2 * XCV_BIAS128 + (XCV_PJ16 << XCV_DSHIFT) - 1;
  localparam signed [XCV_DPROD_W-1:0] XCV_C128_7 = XCV_LOG2 * XCV_BIAS128 + (XCV_PJ7 << XCV_DSHIFT) - 1;
  localparam signed [XCV_DPROD_W-1:0] XCV_C64_34 = XCV_LOG2 * XCV_BIAS64 + (XCV_PJ34 << XCV_DSHIFT) - 1;
  localparam signed [XCV_DPROD_W-1:0] XCV_C64_16 = XCV_LOG2 * XCV_BIAS64 + (XCV_PJ16 << XCV_DSHIFT) - 1;
  localparam signed [XCV_DPROD_W-1:0] XCV_C64_7 = XCV_LOG2 * XCV_BIAS64 + (XCV_PJ7 << XCV_DSHIFT) - 1;

  // For a decimal source j + 6208 = q + 6208 = biased exponent - bias + 6208
  localparam integer XCV_Q128_VALUE = XCV_JOFF_VALUE - RDQ_D128_BIAS;
  localparam integer XCV_Q64_VALUE = XCV_JOFF_VALUE - RDQ_D64_BIAS;
  localparam integer XCV_Q32_VALUE = XCV_JOFF_VALUE - RDQ_D32_BIAS;
  localparam [RDQ_EXP_W-1:0] XCV_Q128 = XCV_Q128_VALUE[RDQ_EXP_W-1:0];
  localparam [RDQ_EXP_W-1:0] XCV_Q64 = XCV_Q64_VALUE[RDQ_EXP_W-1:0];
  localparam [RDQ_EXP_W-1:0] XCV_Q32 = XCV_Q32_VALUE[RDQ_EXP_W-1:0];

  // Binary to decimal: y = T x 2^-sh with sh = 112 - e2 + k - fexp + pshift
  // and e2 = nexp - bias.
  // Product bits from 262 up are kept, above the error of the truncated
  // table entry (below 2^260). The integer of y starts at product bit 397,
  // 457 or 487, plus 0 to 5, for 34, 16 or 7 digits.
  localparam integer XCV_SH_OFF128_VALUE = RDQ_BSIG_W - 1 + RDQ_B128_BIAS;
  localparam integer XCV_SH_OFF64_VALUE = RDQ_BSIG_W - 1 + RDQ_B64_BIAS;
  localparam signed [XCV_WIDE_W-1:0] XCV_SH_OFF128 = XCV_SH_OFF128_VALUE[XCV_WIDE_W-1:0];
  localparam signed [XCV_WIDE_W-1:0] XCV_SH_OFF64 = XCV_SH_OFF64_VALUE[XCV_WIDE_W-1:0];
  localparam signed [XCV_WIDE_W-1:0] XCV_KEEP = 262;
  localparam signed [XCV_WIDE_W-1:0] XCV_BASE34 = 397;
  localparam signed [XCV_WIDE_W-1:0] XCV_BASE16 = 457;
  localparam signed [XCV_WIDE_W-1:0] XCV_BASE7 = 487;

  // Run test of decimal to binary: the midpoint bit of a product whose top
  // bit is 513 lies at 400 for binary128 and 460 for binary64, counted
  // from bit 262
  localparam [XCV_POS_W-1:0] XCV_MID128 = 8'd138;
  localparam [XCV_POS_W-1:0] XCV_MID64 = 8'd198;

  // Decimal to binary: window bit 0 is product bit 371 + top for binary128
  // and 431 + top for binary64, whose exponent is kept 60 lower. Both give
  // 371 + q - lz + fexp - pshift + top.
  localparam signed [XCV_WIDE_W-1:0] XCV_WIN_OFF = 371;

  // Binary clamps, as the multiplier's: the subnormal edge at l = 144 (top
  // of the binary64 placement at l = 84), the fold exponent at l = 64 and
  // the largest exponent that can still round to a finite value
  localparam integer XCV_B64_TOP = RDQ_WIN_W - 1 - XCV_B64_PAD;
  localparam integer XCV_FOLD_POS = 63;
  localparam signed [XCV_WIDE_W-1:0] XCV_EDGE128 = -18'sd16638;
  localparam signed [XCV_WIDE_W-1:0] XCV_FOLD128 = -18'sd16558;
  localparam signed [XCV_WIDE_W-1:0] XCV_HUGE128 = 18'sd16241;
  localparam signed [XCV_WIDE_W-1:0] XCV_EDGE64 = -18'sd1218;
  localparam signed [XCV_WIDE_W-1:0] XCV_FOLD64 = -18'sd1198;
  localparam signed [XCV_WIDE_W-1:0] XCV_HUGE64 = 18'sd881;

  // Decimal clamp: a window exponent below qmin - 35 puts the whole
  // coefficient under the round digit, so only sticky is kept
  localparam signed [RDQ_EXP_W-1:0] XCV_TINY128 = -16'sd6211;
  localparam signed [RDQ_EXP_W-1:0] XCV_TINY64 = -16'sd433;
  localparam signed [RDQ_EXP_W-1:0] XCV_TINY32 = -16'sd136;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire iss_flush;

  input wire xcv_take_e2;
  input wire [RDQ_OPC_W-1:0] xcv_opcode_e2;
  input wire [RDQ_FMT_W-1:0] xcv_format_e2;
  input wire xcv_sign_e2;
  input wire [XCV_CLS_W-1:0] xcv_class_e2;
  input wire [RDQ_COEF_W-1:0] xcv_coef_e2;
  input wire [RDQ_EXP_W-1:0] xcv_exp_e2;
  input wire [RDQ_BSIG_W-1:0] xcv_nsig_e2;
  input wire [RDQ_EXP_W-1:0] xcv_nexp_e2;

  input wire [XCV_STEP-1:0] xcv_arr_low;
  input wire [XCV_HIGH_W-1:0] xcv_arr_high;

  output reg xcv_iter;
  output reg xcv_clear;
  output wire xcv_mcand_load;
  output wire [RDQ_BSIG_W-1:0] xcv_mcand;
  output wire [XCV_STEP-1:0] xcv_chunk;
  output wire xcv_chunk_prev;

  output reg xcv_done;
  output reg [RDQ_WIN_W-1:0] xcv_win;
  output reg xcv_sticky;
  output reg xcv_cin;
  output wire xcv_sign;
  output reg [RDQ_EXP_W-1:0] xcv_exp;
  output wire xcv_spec;
  output wire [XCV_CLS_W-1:0] xcv_spec_class;
  output wire xcv_spec_sign;
  output wire [RDQ_FLAG_W-1:0] xcv_spec_flags;

  input wire [RDQ_BSIG_W-1:0] xcv_mcand_held;
  output wire [1:0] xcv_chk_e6;

  // ===========================================================================
  // E2: decode, exponents and table index
  // ===========================================================================
  wire xcv_start_e2 = xcv_take_e2 & ~iss_flush;

  // The format is the source's, the opcode names the destination
  wire xcv_dec_e2 = (xcv_opcode_e2 == RDQ_OP_CVTD32) | (xcv_opcode_e2 == RDQ_OP_CVTD64) |
      (xcv_opcode_e2 == RDQ_OP_CVTD128);
  wire xcv_d32_e2 = xcv_opcode_e2 == RDQ_OP_CVTD32;
  wire xcv_d64_e2 = xcv_opcode_e2 == RDQ_OP_CVTD64;
  wire xcv_b64_e2 = xcv_opcode_e2 == RDQ_OP_CVTB64;
  wire xcv_src_b64_e2 = xcv_format_e2 == RDQ_FMT_B64;

  // ---------------------------------------------------------------------------
  // Table index: j = 64a + b, row a + 97
  // ---------------------------------------------------------------------------
  // Binary source: d = floor(e2 log10 2) with e2 = nexp - bias, k = d - P
  // and j = -k. Decimal source: j = q.
  wire signed [XCV_DPROD_W-1:0] xcv_nexp_wide_e2 = {
    {(XCV_DPROD_W - RDQ_EXP_W) {xcv_nexp_e2[RDQ_EXP_W-1]}}, xcv_nexp_e2
  };
  reg signed [XCV_DPROD_W-1:0] xcv_jconst_e2;

  always @(*) begin
    if (xcv_src_b64_e2) begin
      xcv_jconst_e2 = xcv_d32_e2 ? XCV_C64_7 : xcv_d64_e2 ? XCV_C64_16 : XCV_C64_34;
    end else begin
      xcv_jconst_e2 = xcv_d32_e2 ? XCV_C128_7 : xcv_d64_e2 ? XCV_C128_16 : XCV_C128_34;
    end
  end

  // Only the bits of j + 6208 are read
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [XCV_DPROD_W-1:0] xcv_jprod_e2 = xcv_jconst_e2 - xcv_nexp_wide_e2 * XCV_LOG2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [XCV_J_W-1:0] xcv_jbin_e2 = xcv_jprod_e2[XCV_DSHIFT+:XCV_J_W];

  wire [RDQ_EXP_W-1:0] xcv_qoff_e2 = (xcv_format_e2 == RDQ_FMT_D32) ? XCV_Q32 :
      (xcv_format_e2 == RDQ_FMT_D64) ? XCV_Q64 : XCV_Q128;
  // The biased exponent stays below 2^14, so its top bits are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RDQ_EXP_W-1:0] xcv_jdec_e2 = xcv_exp_e2 + xcv_qoff_e2;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [XCV_J_W-1:0] xcv_j_e2 = xcv_dec_e2 ? xcv_jbin_e2 : xcv_jdec_e2[XCV_J_W-1:0];

  // ---------------------------------------------------------------------------
  // Operand classes
  // ---------------------------------------------------------------------------
  wire xcv_zero_e2 = xcv_class_e2 == RDQ_CL_ZERO;
  wire xcv_inf_e2 = xcv_class_e2 == RDQ_CL_INF;
  wire xcv_snan_e2 = xcv_class_e2 == RDQ_CL_SNAN;
  wire xcv_nan_e2 = xcv_snan_e2 | (xcv_class_e2 == RDQ_CL_QNAN);

  // ===========================================================================
  // Control
  // ===========================================================================
  reg xcv_run;
  reg xcv_dec;
  reg [XCV_CNT_W-1:0] xcv_count;
  reg xcv_tab;
  reg xcv_sh;
  reg xcv_step;
  reg xcv_last;
  reg xcv_d2b_step;
  reg xcv_d2b_norm;
  reg xcv_mload;
  reg xcv_clamp_load;
  reg xcv_align;
  reg xcv_strip;
  reg xcv_b2d_start;
  reg xcv_b2d_step;
  reg xcv_win_load;

  wire xcv_run_next = ~iss_flush & (xcv_start_e2 | (xcv_run & ~xcv_done));
  wire xcv_dec_next = xcv_start_e2 ? xcv_dec_e2 : xcv_dec;
  wire [XCV_CNT_W-1:0] xcv_count_next = xcv_start_e2 ? {{(XCV_CNT_W - 1) {1'b0}}, 1'b1} :
      xcv_count + {{(XCV_CNT_W - 1) {1'b0}}, 1'b1};

  // Strobes of the next cycle, registered
  reg xcv_tab_next;
  reg xcv_sh_next;
  reg xcv_step_next;
  reg xcv_clear_next;
  reg xcv_iter_next;
  reg xcv_last_next;
  reg xcv_d2b_step_next;
  reg xcv_d2b_norm_next;
  reg xcv_mload_next;
  reg xcv_clamp_load_next;
  reg xcv_align_next;
  reg xcv_strip_next;
  reg xcv_b2d_start_next;
  reg xcv_b2d_step_next;
  reg xcv_win_load_next;
  reg xcv_done_next;

  always @(*) begin
    xcv_tab_next        = xcv_count_next == XCV_N_TAB;
    xcv_sh_next         = xcv_count_next == XCV_N_SH;
    xcv_step_next       = 1'b0;
    xcv_clear_next      = 1'b0;
    xcv_iter_next       = 1'b0;
    xcv_last_next       = 1'b0;
    xcv_d2b_step_next   = 1'b0;
    xcv_d2b_norm_next   = 1'b0;
    xcv_mload_next      = 1'b0;
    xcv_clamp_load_next = 1'b0;
    xcv_align_next      = 1'b0;
    xcv_strip_next      = 1'b0;
    xcv_b2d_start_next  = 1'b0;
    xcv_b2d_step_next   = 1'b0;
    xcv_win_load_next   = 1'b0;
    xcv_done_next       = 1'b0;
    if (xcv_dec_next) begin
      xcv_step_next = (xcv_count_next >= XCV_N_BD_STEP0) & (xcv_count_next < XCV_N_BD_LAST);
      xcv_clear_next = xcv_count_next == XCV_N_BD_STEP0;
      xcv_iter_next = (xcv_count_next >= XCV_N_BD_ITER0) & (xcv_count_next <= XCV_N_BD_LAST);
      xcv_last_next = xcv_count_next == XCV_N_BD_LAST;
      xcv_align_next = xcv_count_next == XCV_N_BD_ALIGN;
      xcv_strip_next = xcv_count_next == XCV_N_BD_STRIP;
      xcv_b2d_start_next = xcv_count_next == XCV_N_BD_B2D;
      xcv_b2d_step_next = (xcv_count_next > XCV_N_BD_B2D) & (xcv_count_next < XCV_N_BD_STRIP);
      xcv_done_next = xcv_count_next == XCV_N_BD_DONE;
    end else begin
      xcv_d2b_step_next = (xcv_count_next >= XCV_N_ONE) & (xcv_count_next < XCV_N_DB_NORM);
      xcv_d2b_norm_next = xcv_count_next == XCV_N_DB_NORM;
      xcv_step_next = (xcv_count_next >= XCV_N_DB_STEP0) & (xcv_count_next < XCV_N_DB_LAST);
      xcv_clear_next = xcv_count_next == XCV_N_DB_STEP0;
      xcv_mload_next = xcv_count_next == XCV_N_DB_STEP0;
      xcv_clamp_load_next = xcv_count_next == XCV_N_DB_ITER0;
      xcv_iter_next = (xcv_count_next >= XCV_N_DB_ITER0) & (xcv_count_next <= XCV_N_DB_LAST);
      xcv_last_next = xcv_count_next == XCV_N_DB_LAST;
      xcv_win_load_next = xcv_count_next == XCV_N_DB_WIN;
      xcv_done_next = xcv_count_next == XCV_N_DB_DONE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xcv_run        <= 1'b0;
      xcv_dec        <= 1'b0;
      xcv_count      <= {XCV_CNT_W{1'b0}};
      xcv_tab        <= 1'b0;
      xcv_sh         <= 1'b0;
      xcv_step       <= 1'b0;
      xcv_clear      <= 1'b0;
      xcv_iter       <= 1'b0;
      xcv_last       <= 1'b0;
      xcv_d2b_step   <= 1'b0;
      xcv_d2b_norm   <= 1'b0;
      xcv_mload      <= 1'b0;
      xcv_clamp_load <= 1'b0;
      xcv_align      <= 1'b0;
      xcv_strip      <= 1'b0;
      xcv_b2d_start  <= 1'b0;
      xcv_b2d_step   <= 1'b0;
      xcv_win_load   <= 1'b0;
      xcv_done       <= 1'b0;
    end else begin
      xcv_run        <= xcv_run_next;
      xcv_dec        <= xcv_dec_next;
      xcv_count      <= xcv_run_next ? xcv_count_next : {XCV_CNT_W{1'b0}};
      xcv_tab        <= xcv_run_next & xcv_tab_next;
      xcv_sh         <= xcv_run_next & xcv_sh_next;
      xcv_step       <= xcv_run_next & xcv_step_next;
      xcv_clear      <= xcv_run_next & xcv_clear_next;
      xcv_iter       <= xcv_run_next & xcv_iter_next;
      xcv_last       <= xcv_run_next & xcv_last_next;
      xcv_d2b_step   <= xcv_run_next & xcv_d2b_step_next;
      xcv_d2b_norm   <= xcv_run_next & xcv_d2b_norm_next;
      xcv_mload      <= xcv_run_next & xcv_mload_next;
      xcv_clamp_load <= xcv_run_next & xcv_clamp_load_next;
      xcv_align      <= xcv_run_next & xcv_align_next;
      xcv_strip      <= xcv_run_next & xcv_strip_next;
      xcv_b2d_start  <= xcv_run_next & xcv_b2d_start_next;
      xcv_b2d_step   <= xcv_run_next & xcv_b2d_step_next;
      xcv_win_load   <= xcv_run_next & xcv_win_load_next;
      xcv_done       <= xcv_run_next & xcv_done_next;
    end
  end

  // ===========================================================================
  // Operation state
  // ===========================================================================
  reg [XCV_J_W-1:0] xcv_j;
  reg [RDQ_EXP_W-1:0] xcv_nexp;
  reg xcv_src_b64;
  reg xcv_d32;
  reg xcv_d64;
  reg xcv_b64;
  reg xcv_zero;
  reg xcv_inf;
  reg xcv_nan;
  reg xcv_snan;
  reg xcv_neg;

  always @(posedge clk) begin
    if (xcv_take_e2) begin
      xcv_j       <= xcv_j_e2;
      xcv_nexp    <= xcv_nexp_e2;
      xcv_src_b64 <= xcv_src_b64_e2;
      xcv_d32     <= xcv_d32_e2;
      xcv_d64     <= xcv_d64_e2;
      xcv_b64     <= xcv_b64_e2;
      xcv_zero    <= xcv_zero_e2;
      xcv_inf     <= xcv_inf_e2;
      xcv_nan     <= xcv_nan_e2;
      xcv_snan    <= xcv_snan_e2;
      xcv_neg     <= xcv_sign_e2;
    end
  end

  // k = -j for a binary source, q = j for a decimal one
  wire [RDQ_EXP_W-1:0] xcv_j_ext = {{(RDQ_EXP_W - XCV_J_W) {1'b0}}, xcv_j};
  wire [RDQ_EXP_W-1:0] xcv_k = XCV_JOFF - xcv_j_ext;
  wire [RDQ_EXP_W-1:0] xcv_q = xcv_j_ext - XCV_JOFF;

  // ===========================================================================
  // Table and serial multiplier
  // ===========================================================================
  wire [RDQ_XCV_W-1:0] xcv_tab_f;
  wire [RDQ_XCV_FEXP_W-1:0] xcv_tab_f_exp;
  wire [RDQ_XCV_P5_W-1:0] xcv_tab_p;
  wire [RDQ_XCV_PSH_W-1:0] xcv_tab_p_shift;

  rdq_bmul_xtab u_xtab (
      .xtab_row    (xcv_j[RDQ_XCV_POW_W+:RDQ_XCV_ROW_W]),
      .xtab_pow    (xcv_j[RDQ_XCV_POW_W-1:0]),
      .xtab_f      (xcv_tab_f),
      .xtab_f_exp  (xcv_tab_f_exp),
      .xtab_p      (xcv_tab_p),
      .xtab_p_shift(xcv_tab_p_shift)
  );

  wire [XCV_STEP-1:0] xcv_f_chunk;
  wire xcv_f_prev;
  wire [RDQ_XCV_P5_W-1:0] xcv_p_held;

  rdq_bmul_xsm u_xsm (
      .clk        (clk),
      .xsm_load   (xcv_tab),
      .xsm_step   (xcv_step),
      .xsm_f      (xcv_tab_f),
      .xsm_p      (xcv_tab_p),
      .xsm_chunk  (xcv_chunk),
      .xsm_prev   (xcv_chunk_prev),
      .xsm_f_chunk(xcv_f_chunk),
      .xsm_f_prev (xcv_f_prev),
      .xsm_p_held (xcv_p_held)
  );

  reg [RDQ_XCV_FEXP_W-1:0] xcv_fexp;
  reg [ RDQ_XCV_PSH_W-1:0] xcv_psh;

  always @(posedge clk) begin
    if (xcv_tab) begin
      xcv_fexp <= xcv_tab_f_exp;
      xcv_psh  <= xcv_tab_p_shift;
    end
  end

  wire signed [XCV_WIDE_W-1:0] xcv_fexp_s = {
    {(XCV_WIDE_W - RDQ_XCV_FEXP_W) {xcv_fexp[RDQ_XCV_FEXP_W-1]}}, xcv_fexp
  };
  wire signed [XCV_WIDE_W-1:0] xcv_psh_s = {{(XCV_WIDE_W - RDQ_XCV_PSH_W) {1'b0}}, xcv_psh};

  // ===========================================================================
  // Coefficient to binary
  // ===========================================================================
  // The coefficient is loaded straight from E2
  wire [RDQ_BSIG_W-1:0] xcv_d2b_value;
  wire [RDQ_BSIG_W-1:0] xcv_d2b_sig;
  wire [XCV_LZ_W-1:0] xcv_d2b_lz;

  rdq_bmul_xd2b u_xd2b (
      .clk       (clk),
      .xd2b_start(xcv_take_e2 & ~xcv_dec_e2),
      .xd2b_step (xcv_d2b_step),
      .xd2b_norm (xcv_d2b_norm),
      .xd2b_coef (xcv_coef_e2),
      .xd2b_value(xcv_d2b_value),
      .xd2b_sig  (xcv_d2b_sig),
      .xd2b_lz   (xcv_d2b_lz)
  );

  // ---------------------------------------------------------------------------
  // Multiplicand
  // ---------------------------------------------------------------------------
  // A binary source is loaded in E2, with binary64 moved to the top. The
  // normalized coefficient follows its normalize.
  wire [RDQ_BSIG_W-1:0] xcv_m_e2 = xcv_src_b64_e2 ?
      {xcv_nsig_e2[XCV_B64_SIG_W-1:0], {XCV_B64_PAD{1'b0}}} : xcv_nsig_e2;

  assign xcv_mcand_load = (xcv_take_e2 & xcv_dec_e2) | xcv_mload;
  assign xcv_mcand = xcv_mload ? xcv_d2b_sig : xcv_m_e2;

  // ===========================================================================
  // Exponents and clamps
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Binary to decimal
  // ---------------------------------------------------------------------------
  wire signed [XCV_WIDE_W-1:0] xcv_nexp_s = {
    {(XCV_WIDE_W - RDQ_EXP_W) {xcv_nexp[RDQ_EXP_W-1]}}, xcv_nexp
  };
  wire signed [XCV_WIDE_W-1:0] xcv_k_s = {{(XCV_WIDE_W - RDQ_EXP_W) {xcv_k[RDQ_EXP_W-1]}}, xcv_k};
  wire signed [XCV_WIDE_W-1:0] xcv_sh_off = xcv_src_b64 ? XCV_SH_OFF64 : XCV_SH_OFF128;
  wire signed [XCV_WIDE_W-1:0] xcv_sh_full = xcv_sh_off - xcv_nexp_s + xcv_k_s - xcv_fexp_s +
      xcv_psh_s;
  wire signed [XCV_WIDE_W-1:0] xcv_base = xcv_d32 ? XCV_BASE7 : xcv_d64 ? XCV_BASE16 : XCV_BASE34;
  // The fine shift is 0 to 5 and the run field 135 to 229 bits long
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [XCV_WIDE_W-1:0] xcv_fine_full = xcv_sh_full - xcv_base;
  wire signed [XCV_WIDE_W-1:0] xcv_top_full = xcv_sh_full - XCV_KEEP;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [XCV_POS_W-1:0] xcv_mask_top = xcv_dec ? xcv_top_full[XCV_POS_W-1:0] :
      xcv_b64 ? XCV_MID64 : XCV_MID128;

  wire [RDQ_EXP_W-1:0] xcv_k_less = xcv_k - {{(RDQ_EXP_W - 1) {1'b0}}, 1'b1};
  wire signed [RDQ_EXP_W-1:0] xcv_k_less_s = xcv_k_less;
  wire signed [RDQ_EXP_W-1:0] xcv_k_exp_s = xcv_k;
  wire signed [RDQ_EXP_W-1:0] xcv_tiny_lim = xcv_d32 ? XCV_TINY32 : xcv_d64 ? XCV_TINY64 :
      XCV_TINY128;

  reg [XCV_FINE_W-1:0] xcv_fine;
  reg xcv_tiny_long;
  reg xcv_tiny_short;

  always @(posedge clk) begin
    if (xcv_sh) begin
      xcv_fine       <= xcv_fine_full[XCV_FINE_W-1:0];
      xcv_tiny_long  <= xcv_k_exp_s < xcv_tiny_lim;
      xcv_tiny_short <= xcv_k_less_s < xcv_tiny_lim;
    end
  end

  // ---------------------------------------------------------------------------
  // Decimal to binary
  // ---------------------------------------------------------------------------
  // The exponent of window bit 0 for a product top at 513 or 514, and the
  // clamps of both, so the product's top bit only picks.
  wire signed [XCV_WIDE_W-1:0] xcv_q_s = {{(XCV_WIDE_W - RDQ_EXP_W) {xcv_q[RDQ_EXP_W-1]}}, xcv_q};
  wire signed [XCV_WIDE_W-1:0] xcv_lz_s = {{(XCV_WIDE_W - XCV_LZ_W) {1'b0}}, xcv_d2b_lz};
  wire signed [XCV_WIDE_W-1:0] xcv_wexp_full = XCV_WIN_OFF + xcv_q_s - xcv_lz_s + xcv_fexp_s -
      xcv_psh_s;

  reg signed [XCV_WIDE_W-1:0] xcv_wexp;

  always @(posedge clk) begin
    if (xcv_mload) begin
      xcv_wexp <= xcv_wexp_full;
    end
  end

  wire signed [XCV_WIDE_W-1:0] xcv_wexp_up = xcv_wexp + 18'sd1;
  wire signed [XCV_WIDE_W-1:0] xcv_edge = xcv_b64 ? XCV_EDGE64 : XCV_EDGE128;
  wire signed [XCV_WIDE_W-1:0] xcv_huge_lim = xcv_b64 ? XCV_HUGE64 : XCV_HUGE128;

  reg [RDQ_EXP_W-1:0] xcv_wexp_lo;
  reg [RDQ_EXP_W-1:0] xcv_wexp_hi;
  reg [1:0] xcv_huge_sel;
  reg [1:0] xcv_fold_sel;
  reg [1:0] xcv_edge_sel;

  always @(posedge clk) begin
    if (xcv_clamp_load) begin
      xcv_wexp_lo  <= xcv_wexp[RDQ_EXP_W-1:0];
      xcv_wexp_hi  <= xcv_wexp_up[RDQ_EXP_W-1:0];
      xcv_huge_sel <= {xcv_wexp_up > xcv_huge_lim, xcv_wexp > xcv_huge_lim};
      xcv_fold_sel <= {xcv_wexp_up <= xcv_edge, xcv_wexp <= xcv_edge};
      xcv_edge_sel <= {xcv_wexp_up == xcv_edge, xcv_wexp == xcv_edge};
    end
  end

  // ===========================================================================
  // Product, run test and windows
  // ===========================================================================
  wire [RDQ_XCV_INT_W-1:0] xcv_y;
  wire [RDQ_WIN_W-1:0] xcv_bin_win;
  wire xcv_zeros;
  wire xcv_ones;
  wire xcv_top2;
  wire [XCV_LOW_W-1:0] xcv_low_held;
  wire [XCV_HIGH_W-1:0] xcv_high_held;

  rdq_bmul_xcv_prod u_prod (
      .clk           (clk),
      .prod_iter     (xcv_iter),
      .prod_last     (xcv_last),
      .prod_low_in   (xcv_arr_low),
      .prod_high_in  (xcv_arr_high),
      .prod_mask_load(xcv_sh),
      .prod_mask_top (xcv_mask_top),
      .prod_align    (xcv_align),
      .prod_fine     (xcv_fine),
      .prod_d32      (xcv_d32),
      .prod_d64      (xcv_d64),
      .prod_win_load (xcv_win_load),
      .prod_b64      (xcv_b64),
      .prod_y        (xcv_y),
      .prod_win      (xcv_bin_win),
      .prod_zeros    (xcv_zeros),
      .prod_ones     (xcv_ones),
      .prod_top2     (xcv_top2),
      .prod_low_held (xcv_low_held),
      .prod_high_held(xcv_high_held)
  );

  wire [RDQ_WIN_W-1:0] xcv_dec_win;
  wire [RDQ_EXP_W-1:0] xcv_dexp;
  wire xcv_long;
  wire [RDQ_WIN_W-1:0] xcv_bcd_held;

  rdq_bmul_xcv_dec u_dec (
      .clk          (clk),
      .dec_b2d_start(xcv_b2d_start),
      .dec_b2d_step (xcv_b2d_step),
      .dec_y        (xcv_y),
      .dec_strip    (xcv_strip),
      .dec_exact    (xcv_zeros | xcv_ones),
      .dec_k        (xcv_k),
      .dec_d32      (xcv_d32),
      .dec_d64      (xcv_d64),
      .dec_win      (xcv_dec_win),
      .dec_exp      (xcv_dexp),
      .dec_long     (xcv_long),
      .dec_bcd_held (xcv_bcd_held)
  );

  // ===========================================================================
  // Residue check of the product
  // ===========================================================================
  wire xcv_prod_chk_e6;

  rdq_bmul_xres u_xres (
      .clk            (clk),
      .rst_n          (rst_n),
      .iss_flush      (iss_flush),
      .xres_tab       (xcv_tab),
      .xres_tab_f     (xcv_tab_f),
      .xres_tab_p     (xcv_tab_p),
      .xres_mcand_load(xcv_mcand_load),
      .xres_mcand_new (xcv_mcand),
      .xres_step      (xcv_step),
      .xres_f_chunk   (xcv_f_chunk),
      .xres_f_prev    (xcv_f_prev),
      .xres_clear     (xcv_clear),
      .xres_iter      (xcv_iter),
      .xres_s_chunk   (xcv_chunk),
      .xres_s_prev    (xcv_chunk_prev),
      .xres_drop      (xcv_low_held[XCV_STEP-1:0]),
      .xres_last      (xcv_last),
      .xres_p_held    (xcv_p_held),
      .xres_m_held    (xcv_mcand_held),
      .xres_low       (xcv_low_held),
      .xres_high      (xcv_high_held),
      .xres_done      (xcv_done),
      .xres_fail_e6   (xcv_prod_chk_e6)
  );

  // ===========================================================================
  // Modulo 3 check of the converters
  // ===========================================================================
  wire xcv_cvt_chk_e6;

  rdq_bmul_xcres u_xcres (
      .clk            (clk),
      .rst_n          (rst_n),
      .iss_flush      (iss_flush),
      .xcres_d2b_start(xcv_take_e2 & ~xcv_dec_e2),
      .xcres_coef_e2  (xcv_coef_e2),
      .xcres_d2b_step (xcv_d2b_step),
      .xcres_d2b_norm (xcv_d2b_norm),
      .xcres_d2b_value(xcv_d2b_value),
      .xcres_b2d_start(xcv_b2d_start),
      .xcres_y        (xcv_y),
      .xcres_b2d_step (xcv_b2d_step),
      .xcres_strip    (xcv_strip),
      .xcres_bcd      (xcv_bcd_held),
      .xcres_done     (xcv_done),
      .xcres_fail_e6  (xcv_cvt_chk_e6)
  );

  assign xcv_chk_e6 = {xcv_cvt_chk_e6, xcv_prod_chk_e6};

  // ===========================================================================
  // Result
  // ===========================================================================
  wire xcv_exact = xcv_zeros | xcv_ones;
  wire xcv_finite = ~xcv_zero & ~xcv_inf & ~xcv_nan;

  // ---------------------------------------------------------------------------
  // Decimal destination
  // ---------------------------------------------------------------------------
  wire xcv_tiny = xcv_long ? xcv_tiny_long : xcv_tiny_short;
  wire [RDQ_EXP_W-1:0] xcv_tiny_exp = xcv_tiny_lim;

  // ---------------------------------------------------------------------------
  // Binary destination
  // ---------------------------------------------------------------------------
  wire xcv_huge = xcv_top2 ? xcv_huge_sel[1] : xcv_huge_sel[0];
  wire xcv_fold = xcv_top2 ? xcv_fold_sel[1] : xcv_fold_sel[0];
  wire xcv_at_edge = xcv_top2 ? xcv_edge_sel[1] : xcv_edge_sel[0];
  wire [RDQ_EXP_W-1:0] xcv_bexp = xcv_top2 ? xcv_wexp_hi : xcv_wexp_lo;
  wire xcv_round_bit = xcv_at_edge & (xcv_b64 ? xcv_bin_win[XCV_B64_TOP] : xcv_bin_win[RDQ_WIN_W-1]);
  wire [RDQ_EXP_W-1:0] xcv_huge_exp = xcv_b64 ? XCV_HUGE64[RDQ_EXP_W-1:0] :
      XCV_HUGE128[RDQ_EXP_W-1:0];
  wire [RDQ_EXP_W-1:0] xcv_fold_exp = xcv_b64 ? XCV_FOLD64[RDQ_EXP_W-1:0] :
      XCV_FOLD128[RDQ_EXP_W-1:0];
  wire [RDQ_WIN_W-1:0] xcv_huge_win = xcv_b64 ? {{(RDQ_WIN_W - XCV_B64_TOP - 1) {1'b0}}, 1'b1,
      {XCV_B64_TOP{1'b0}}} : {1'b1, {(RDQ_WIN_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Observation
  // ---------------------------------------------------------------------------
  // Read by the coverage checker, valid with xcv_done
  wire xcv_clamp = xcv_finite & (xcv_dec ? xcv_tiny : (xcv_huge | xcv_fold));
  /* verilator lint_off UNUSEDSIGNAL */
  wire xcv_run_zeros = xcv_finite & ~xcv_clamp & xcv_zeros;
  wire xcv_run_ones = xcv_finite & ~xcv_clamp & xcv_ones;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Hand-over
  // ---------------------------------------------------------------------------
  // Zeros go as an exact zero window with exponent 0, which the preferred
  // exponent of 0 keeps. Infinities and NaNs go as special results over an
  // empty window.
  always @(*) begin
    xcv_win    = {RDQ_WIN_W{1'b0}};
    xcv_sticky = 1'b0;
    xcv_cin    = 1'b0;
    xcv_exp    = {RDQ_EXP_W{1'b0}};
    if (!xcv_finite) begin
      xcv_win = {RDQ_WIN_W{1'b0}};
    end else if (xcv_dec) begin
      if (xcv_tiny) begin
        xcv_sticky = 1'b1;
        xcv_exp    = xcv_tiny_exp;
      end else begin
        xcv_win    = xcv_dec_win;
        xcv_sticky = ~xcv_exact;
        xcv_exp    = xcv_dexp;
      end
    end else if (xcv_huge) begin
      xcv_win    = xcv_huge_win;
      xcv_sticky = 1'b1;
      xcv_exp    = xcv_huge_exp;
    end else if (xcv_fold) begin
      xcv_win    = {{(RDQ_WIN_W - XCV_FOLD_POS - 1) {1'b0}}, xcv_round_bit, {XCV_FOLD_POS{1'b0}}};
      xcv_sticky = 1'b1;
      xcv_exp    = xcv_fold_exp;
    end else begin
      xcv_win    = xcv_bin_win;
      xcv_sticky = ~xcv_exact;
      xcv_cin    = xcv_ones;
      xcv_exp    = xcv_bexp;
    end
  end

  // Decimal and binary NaN results are quiet, positive and carry no payload
  assign xcv_sign = xcv_neg;
  assign xcv_spec = xcv_inf | xcv_nan;
  assign xcv_spec_class = xcv_nan ? RDQ_CL_QNAN : RDQ_CL_INF;
  assign xcv_spec_sign = ~xcv_nan & xcv_neg;
  assign xcv_spec_flags = {xcv_snan, {(RDQ_FLAG_W - 1) {1'b0}}};

endmodule
