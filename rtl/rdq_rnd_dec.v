// ============================================================================
// rdq_rnd_dec.v : rounding decision for every attribute
// ============================================================================
module rdq_rnd_dec (
    dec_rm,
    dec_sign,
    dec_lsb,
    dec_round,
    dec_sticky,
    dec_inc
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Round digit classes
  // ---------------------------------------------------------------------------
  // The first discarded digit against half a unit: 0, 1 to 4, 5 or 6 to 9
  // (code 1 is below half). A binary round bit is ZERO or HALF.
  localparam integer DEC_CLS_W = 2;
  localparam [DEC_CLS_W-1:0] DEC_ZERO = 2'd0;
  localparam [DEC_CLS_W-1:0] DEC_HALF = 2'd2;
  localparam [DEC_CLS_W-1:0] DEC_ABOVE = 2'd3;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire [RDQ_RM_W-1:0] dec_rm;
  input wire dec_sign;
  input wire dec_lsb;
  input wire [DEC_CLS_W-1:0] dec_round;
  input wire dec_sticky;
  output reg dec_inc;

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  wire dec_above = dec_round == DEC_ABOVE;
  wire dec_half = dec_round == DEC_HALF;
  wire dec_inexact = (dec_round != DEC_ZERO) | dec_sticky;

  always @(*) begin
    case (dec_rm)
      RDQ_RM_RNE: dec_inc = dec_above | (dec_half & (dec_sticky | dec_lsb));
      RDQ_RM_RNA: dec_inc = dec_above | dec_half;
      RDQ_RM_RUP: dec_inc = ~dec_sign & dec_inexact;
      RDQ_RM_RDN: dec_inc = dec_sign & dec_inexact;
      default:    dec_inc = 1'b0;
    endcase
  end

endmodule
