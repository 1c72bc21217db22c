// ============================================================================
// rdq_bmul_xb2d.v : binary integer to BCD, 11 bits a cycle
// ============================================================================
module rdq_bmul_xb2d (
    clk,
    xb2d_start,
    xb2d_step,
    xb2d_bin,
    xb2d_bcd
);
  `include "rdq_defs.vh"
  `include "rdq_xcv.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer XB2D_DIG_BITS = 4;
  localparam integer XB2D_DIGITS = 36;
  localparam integer XB2D_BCD_W = XB2D_DIGITS * XB2D_DIG_BITS;
  localparam integer XB2D_BIN_W = RDQ_XCV_INT_W;
  localparam integer XB2D_GROUP_W = RDQ_XCV_B2D_BITS;
  localparam integer XB2D_REST_W = XB2D_GROUP_W * (RDQ_XCV_B2D_STEPS - 1);
  localparam integer XB2D_TOP_W = XB2D_BIN_W - XB2D_REST_W;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire xb2d_start;
  input wire xb2d_step;
  input wire [XB2D_BIN_W-1:0] xb2d_bin;

  output reg [XB2D_BCD_W-1:0] xb2d_bcd;

  // ---------------------------------------------------------------------------
  // Next group
  // ---------------------------------------------------------------------------
  reg [XB2D_REST_W-1:0] xb2d_rest;

  wire [XB2D_GROUP_W-1:0] xb2d_group = xb2d_start ?
      {{(XB2D_GROUP_W - XB2D_TOP_W) {1'b0}}, xb2d_bin[XB2D_BIN_W-1-:XB2D_TOP_W]} :
      xb2d_rest[XB2D_REST_W-1-:XB2D_GROUP_W];

  // ---------------------------------------------------------------------------
  // BCD x 2048 plus group
  // ---------------------------------------------------------------------------
  // Eleven carry-free doublings, each taking one group bit into the units
  // digit. Twice a digit v is 10 c + 2 (v mod 5), so the carry c = (v >= 5)
  // of the digit below fills bit 0 and goes no further. The terms below are
  // written for digits 0 to 9 only, which keeps every doubling two gates
  // deep. The top digit stays below 4, as the value is below 2^118.
  reg [XB2D_BCD_W-1:0] xb2d_next;
  reg [XB2D_BCD_W-1:0] xb2d_prev;
  reg [XB2D_DIG_BITS-1:0] xb2d_digit;
  reg [XB2D_DIG_BITS-1:0] xb2d_below;
  reg xb2d_carry;
  integer bit_index;
  integer digit;

  always @(*) begin
    xb2d_next = xb2d_start ? {XB2D_BCD_W{1'b0}} : xb2d_bcd;
    for (bit_index = XB2D_GROUP_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      xb2d_prev = xb2d_next;
      for (digit = 0; digit < XB2D_DIGITS; digit = digit + 1) begin
        xb2d_digit = xb2d_prev[digit*XB2D_DIG_BITS+:XB2D_DIG_BITS];
        if (digit == 0) begin
          xb2d_below = 4'd0;
          xb2d_carry = xb2d_group[bit_index];
        end else begin
          xb2d_below = xb2d_prev[(digit-1)*XB2D_DIG_BITS+:XB2D_DIG_BITS];
          xb2d_carry = xb2d_below[3] | (xb2d_below[2] & (xb2d_below[1] | xb2d_below[0]));
        end
        xb2d_next[digit*XB2D_DIG_BITS+:XB2D_DIG_BITS] = {
          (xb2d_digit[2] & ~xb2d_digit[1] & ~xb2d_digit[0]) | (xb2d_digit[3] & xb2d_digit[0]),
          (~xb2d_digit[3] & ~xb2d_digit[2] & xb2d_digit[1]) |
              (xb2d_digit[2] & xb2d_digit[1] & xb2d_digit[0]) | (xb2d_digit[3] & ~xb2d_digit[0]),
          (~xb2d_digit[3] & ~xb2d_digit[2] & xb2d_digit[0]) |
              (xb2d_digit[2] & xb2d_digit[1] & ~xb2d_digit[0]) | (xb2d_digit[3] & ~xb2d_digit[0]),
          xb2d_carry
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (xb2d_start) begin
      xb2d_bcd  <= xb2d_next;
      xb2d_rest <= xb2d_bin[XB2D_REST_W-1:0];
    end else if (xb2d_step) begin
      xb2d_bcd  <= xb2d_next;
      xb2d_rest <= {xb2d_rest[XB2D_REST_W-XB2D_GROUP_W-1:0], {XB2D_GROUP_W{1'b0}}};
    end
  end

endmodule
