// ============================================================================
// rdq_bmul_xcv_dec.v : decimal result of a binary to decimal conversion
// ============================================================================
module rdq_bmul_xcv_dec (
    clk,
    dec_b2d_start,
    dec_b2d_step,
    dec_y,
    dec_strip,
    dec_exact,
    dec_k,
    dec_d32,
    dec_d64,
    dec_win,
    dec_exp,
    dec_long,
    dec_bcd_held
);
  `include "rdq_defs.vh"
  `include "rdq_xcv.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer DEC_DIG_BITS = 4;
  localparam integer DEC_TZ_W = 6;
  localparam integer DEC_EXT_W = RDQ_WIN_W + DEC_DIG_BITS;
  localparam signed [RDQ_EXP_W-1:0] DEC_TWO = 16'sd2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire dec_b2d_start;
  input wire dec_b2d_step;
  input wire [RDQ_XCV_INT_W-1:0] dec_y;
  input wire dec_strip;
  input wire dec_exact;
  input wire [RDQ_EXP_W-1:0] dec_k;
  input wire dec_d32;
  input wire dec_d64;

  output wire [RDQ_WIN_W-1:0] dec_win;
  output reg [RDQ_EXP_W-1:0] dec_exp;
  output reg dec_long;

  // Flops that the residue check reads
  output wire [RDQ_WIN_W-1:0] dec_bcd_held;

  // ===========================================================================
  // Binary to BCD
  // ===========================================================================
  wire [RDQ_WIN_W-1:0] dec_bcd;

  assign dec_bcd_held = dec_bcd;

  rdq_bmul_xb2d u_xb2d (
      .clk       (clk),
      .xb2d_start(dec_b2d_start),
      .xb2d_step (dec_b2d_step),
      .xb2d_bin  (dec_y),
      .xb2d_bcd  (dec_bcd)
  );

  // ===========================================================================
  // Placement and strip
  // ===========================================================================
  // The integer y of P + 1 or P + 2 digits has its leading digit placed at
  // window digit P + 1, so the pipeline keeps P digits from digit 2 and
  // the digits below are the round digits. Its exponent E of window digit 0
  // is k, or k - 1 for the shorter integer.
  wire [DEC_DIG_BITS-1:0] dec_top_digit = dec_d32 ?
      dec_bcd[(RDQ_DIG7+1)*DEC_DIG_BITS+:DEC_DIG_BITS] : dec_d64 ?
      dec_bcd[(RDQ_DIG16+1)*DEC_DIG_BITS+:DEC_DIG_BITS] :
      dec_bcd[(RDQ_DIG34+1)*DEC_DIG_BITS+:DEC_DIG_BITS];
  wire dec_long_now = |dec_top_digit;

  // ---------------------------------------------------------------------------
  // Trailing zero digits
  // ---------------------------------------------------------------------------
  integer digit;
  reg [DEC_TZ_W-1:0] dec_tz;
  reg dec_found;

  always @(*) begin
    dec_tz    = RDQ_WIN_DIG[DEC_TZ_W-1:0];
    dec_found = 1'b0;
    for (digit = 0; digit < RDQ_WIN_DIG; digit = digit + 1) begin
      if (!dec_found && (|dec_bcd[digit*DEC_DIG_BITS+:DEC_DIG_BITS])) begin
        dec_tz    = digit[DEC_TZ_W-1:0];
        dec_found = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Strip toward exponent 0
  // ---------------------------------------------------------------------------
  // An exact result moves right by s = min(-(E + 2), tz - 2), at least 0,
  // where tz counts the window's trailing zero digits. Its digits 1 and 0
  // stay zero, and digit 2 then has the exponent closest to 0 that keeps
  // the value, because the pipeline does not round at the preferred
  // exponent of a conversion.
  wire [RDQ_EXP_W-1:0] dec_e = dec_long_now ? dec_k : dec_k - 16'd1;
  wire signed [RDQ_EXP_W-1:0] dec_room = -$signed(dec_e) - DEC_TWO;
  wire signed [RDQ_EXP_W-1:0] dec_zeros = $signed(
      {{(RDQ_EXP_W - DEC_TZ_W) {1'b0}}, dec_tz}
  ) + {{(RDQ_EXP_W - 1) {1'b0}}, ~dec_long_now} - DEC_TWO;
  wire signed [RDQ_EXP_W-1:0] dec_less = (dec_room < dec_zeros) ? dec_room : dec_zeros;
  wire [DEC_TZ_W-1:0] dec_s = (dec_exact && (dec_less > 0)) ? dec_less[DEC_TZ_W-1:0] :
      {DEC_TZ_W{1'b0}};

  // The placement and the strip are one right shift of {bcd, 0} by s plus
  // one for the longer integer
  reg [DEC_TZ_W-1:0] dec_shift;

  always @(posedge clk) begin
    if (dec_strip) begin
      dec_long  <= dec_long_now;
      dec_shift <= dec_s + {{(DEC_TZ_W - 1) {1'b0}}, dec_long_now};
      dec_exp   <= dec_e + {{(RDQ_EXP_W - DEC_TZ_W) {1'b0}}, dec_s};
    end
  end

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------
  // The integer's digits keep their flop until the hand-over
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEC_EXT_W-1:0] dec_ext = {dec_bcd, {DEC_DIG_BITS{1'b0}}} >> {dec_shift, 2'b00};
  /* verilator lint_on UNUSEDSIGNAL */

  assign dec_win = dec_ext[RDQ_WIN_W-1:0];

endmodule
