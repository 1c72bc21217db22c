// ============================================================================
// rdq_bdiv_sel.v : radix-4 quotient and root digit selection
// ============================================================================
module rdq_bdiv_sel (
    sel_est,
    sel_index,
    sel_pos,
    sel_neg,
    sel_two
);
  `include "rdq_bdiv.vh"

  localparam integer SEL_EST_W = 8;
  localparam integer SEL_INDEX_W = 3;

  input wire [SEL_EST_W-1:0] sel_est;
  input wire [SEL_INDEX_W-1:0] sel_index;
  output wire sel_pos;
  output wire sel_neg;
  output wire sel_two;

  // ---------------------------------------------------------------------------
  // Thresholds of the divisor interval
  // ---------------------------------------------------------------------------
  wire signed [SEL_EST_W-1:0] sel_neg1 = BDIV_SEL_NEG1[sel_index*SEL_EST_W+:SEL_EST_W];
  wire signed [SEL_EST_W-1:0] sel_zero = BDIV_SEL_ZERO[sel_index*SEL_EST_W+:SEL_EST_W];
  wire signed [SEL_EST_W-1:0] sel_pos1 = BDIV_SEL_POS1[sel_index*SEL_EST_W+:SEL_EST_W];
  wire signed [SEL_EST_W-1:0] sel_pos2 = BDIV_SEL_POS2[sel_index*SEL_EST_W+:SEL_EST_W];

  // ---------------------------------------------------------------------------
  // Digit in sign and magnitude
  // ---------------------------------------------------------------------------
  wire signed [SEL_EST_W-1:0] sel_est_s = sel_est;
  wire sel_ge_neg1 = sel_est_s >= sel_neg1;
  wire sel_ge_zero = sel_est_s >= sel_zero;
  wire sel_ge_pos1 = sel_est_s >= sel_pos1;
  wire sel_ge_pos2 = sel_est_s >= sel_pos2;

  assign sel_pos = sel_ge_pos1;
  assign sel_neg = ~sel_ge_zero;
  assign sel_two = sel_ge_pos2 | ~sel_ge_neg1;

endmodule
