// ============================================================================
// rdq_dmul_sums.v : multiplicand multiples that need carries
// ============================================================================
module rdq_dmul_sums (
    sums_x1,
    sums_x2,
    sums_x4,
    sums_x5,
    sums_x3,
    sums_x6,
    sums_x7,
    sums_x9
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer SUMS_DIG_BITS = 4;
  localparam integer SUMS_DIGITS = RDQ_DIG34 + 1;
  localparam integer SUMS_W = SUMS_DIG_BITS * SUMS_DIGITS;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire [SUMS_W-1:0] sums_x1;
  input wire [SUMS_W-1:0] sums_x2;
  input wire [SUMS_W-1:0] sums_x4;
  input wire [SUMS_W-1:0] sums_x5;
  output wire [SUMS_W-1:0] sums_x3;
  output wire [SUMS_W-1:0] sums_x6;
  output wire [SUMS_W-1:0] sums_x7;
  output wire [SUMS_W-1:0] sums_x9;

  // ---------------------------------------------------------------------------
  // Adders
  // ---------------------------------------------------------------------------
  // Nine times a 34-digit coefficient still fits 35 digits, so no carry
  // leaves these adders. Nine is taken as 5 + 4 rather than 8 + 1.
  /* verilator lint_off UNUSEDSIGNAL */
  wire sums_cout3;
  wire sums_cout6;
  wire sums_cout7;
  wire sums_cout9;
  /* verilator lint_on UNUSEDSIGNAL */

  rdq_dmul_cpa #(
      .DIGITS(SUMS_DIGITS)
  ) u_add3 (
      .cpa_a   (sums_x2),
      .cpa_b   (sums_x1),
      .cpa_sum (sums_x3),
      .cpa_cout(sums_cout3)
  );

  rdq_dmul_cpa #(
      .DIGITS(SUMS_DIGITS)
  ) u_add6 (
      .cpa_a   (sums_x4),
      .cpa_b   (sums_x2),
      .cpa_sum (sums_x6),
      .cpa_cout(sums_cout6)
  );

  rdq_dmul_cpa #(
      .DIGITS(SUMS_DIGITS)
  ) u_add7 (
      .cpa_a   (sums_x5),
      .cpa_b   (sums_x2),
      .cpa_sum (sums_x7),
      .cpa_cout(sums_cout7)
  );

  rdq_dmul_cpa #(
      .DIGITS(SUMS_DIGITS)
  ) u_add9 (
      .cpa_a   (sums_x5),
      .cpa_b   (sums_x4),
      .cpa_sum (sums_x9),
      .cpa_cout(sums_cout9)
  );

endmodule
