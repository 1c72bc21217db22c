// ============================================================================
// rdq_bmul_xcv_dec.v : decimal result of a binary to decimal conversion
// ============================================================================
module rdq_bmul_xcv_dec (
    clk,
    dec_inc,
    dec_y,
    dec_ones,
    dec_b2d_start,
    dec_b2d_step,
    dec_d32,
    dec_d64,
    dec_win,
    dec_long,
    dec_tz
);
  `include "rdq_defs.vh"
  `include "rdq_xcv.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer DEC_DIG_BITS = 4;
  localparam integer DEC_TZ_W = 6;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire dec_inc;
  input wire [RDQ_XCV_INT_W-1:0] dec_y;
  input wire dec_ones;
  input wire dec_b2d_start;
  input wire dec_b2d_step;
  input wire dec_d32;
  input wire dec_d64;

  output wire [RDQ_WIN_W-1:0] dec_win;
  output wire dec_long;
  output reg [DEC_TZ_W-1:0] dec_tz;

  // ===========================================================================
  // Integer of y
  // ===========================================================================
  // A run of ones below the integer means the fraction is exactly one, so
  // the integer goes up by one. The sum never passes 2 x 10^(P+1).
  reg [RDQ_XCV_INT_W-1:0] dec_bin;

  always @(posedge clk) begin
    if (dec_inc) begin
      dec_bin <= dec_y + {{(RDQ_XCV_INT_W - 1) {1'b0}}, dec_ones};
    end
  end

  // ===========================================================================
  // Binary to BCD
  // ===========================================================================
  wire [RDQ_WIN_W-1:0] dec_bcd;

  rdq_bmul_xb2d u_xb2d (
      .clk       (clk),
      .xb2d_start(dec_b2d_start),
      .xb2d_step (dec_b2d_step),
      .xb2d_bin  (dec_bin),
      .xb2d_bcd  (dec_bcd)
  );

  // ===========================================================================
  // Window
  // ===========================================================================
  // The integer has P + 1 or P + 2 digits. Its leading digit goes to window
  // digit P + 1, so the pipeline keeps P digits from digit 2 and the digits
  // below are the round digits.
  wire [DEC_DIG_BITS-1:0] dec_top_digit = dec_d32 ? dec_bcd[(RDQ_DIG7+1)*DEC_DIG_BITS+:DEC_DIG_BITS] :
      dec_d64 ? dec_bcd[(RDQ_DIG16+1)*DEC_DIG_BITS+:DEC_DIG_BITS] :
      dec_bcd[(RDQ_DIG34+1)*DEC_DIG_BITS+:DEC_DIG_BITS];

  assign dec_long = |dec_top_digit;
  assign dec_win = dec_long ? dec_bcd : {dec_bcd[RDQ_WIN_W-DEC_DIG_BITS-1:0], {DEC_DIG_BITS{1'b0}}};

  // ---------------------------------------------------------------------------
  // Trailing zero digits
  // ---------------------------------------------------------------------------
  integer digit;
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

endmodule
