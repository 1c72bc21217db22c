// ============================================================================
// rdq_ddiv_res.v : residue check of the decimal divide and root
// ============================================================================
module rdq_ddiv_res (
    clk,
    rst_n,
    res_start_e2,
    res_coef0_e2,
    res_coef1_e2,
    res_tail,
    res_fire,
    res_cancel,
    res_judge,
    res_sqrt,
    res_norm0,
    res_norm1,
    res_mult,
    res_rem_tl,
    res_rem_neg_tl,
    res_quo_t2,
    res_chk_e6
);

  localparam integer COEF_W = 136;
  localparam integer MDIG = 35;
  localparam integer MW = 4 * MDIG;
  localparam integer NMULT = 9;
  localparam integer RW = 148;
  localparam integer QW = 144;

  input wire clk;
  input wire rst_n;
  input wire res_start_e2;
  input wire [COEF_W-1:0] res_coef0_e2;
  input wire [COEF_W-1:0] res_coef1_e2;
  input wire res_tail;
  input wire res_fire;
  input wire res_cancel;
  input wire res_judge;
  input wire res_sqrt;
  input wire [COEF_W-1:0] res_norm0;
  input wire [COEF_W-1:0] res_norm1;
  input wire [NMULT*MW-1:0] res_mult;
  input wire [RW-1:0] res_rem_tl;
  input wire res_rem_neg_tl;
  input wire [QW-1:0] res_quo_t2;
  output reg res_chk_e6;

  // ===========================================================================
  // E2: operand residues
  // ===========================================================================
  // Taken from the unpacked coefficients, so that the normalize shift and
  // the E3 registers are covered. A digit shift keeps a residue modulo 9.
  wire [3:0] res_coef0_r;
  wire [3:0] res_coef1_r;

  rdq_res #(
      .WIDTH (COEF_W),
      .SIGNED(0)
  ) u_coef0 (
      .res_dec  (1'b1),
      .res_value(res_coef0_e2),
      .res_out  (res_coef0_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (COEF_W),
      .SIGNED(0)
  ) u_coef1 (
      .res_dec  (1'b1),
      .res_value(res_coef1_e2),
      .res_out  (res_coef1_r),
      .res_mod3 ()
  );

  reg [3:0] res_cap0;
  reg [3:0] res_cap1;

  always @(posedge clk) begin
    if (res_start_e2) begin
      res_cap0 <= res_coef0_r;
      res_cap1 <= res_coef1_r;
    end
  end

  // ===========================================================================
  // Tail, first cycle: remainder and held operands
  // ===========================================================================
  // The check keeps its own copy of the remainder sign, so that a flip of
  // the divider's copy, which picks the quotient, fails the relation.
  // The resolved remainder is held modulo 10^37 and lies within 21 of zero
  // in units of digit 34, so digit 36 is 9 exactly when it is negative.
  // Taken as a signed field it has the residue of the true remainder.
  wire [3:0] res_rem_r;
  wire [3:0] res_norm0_r;
  wire [3:0] res_norm1_r;
  wire [4*NMULT-1:0] res_mult_r;

  rdq_res #(
      .WIDTH (RW),
      .SIGNED(1)
  ) u_rem (
      .res_dec  (1'b1),
      .res_value(res_rem_tl),
      .res_out  (res_rem_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (COEF_W),
      .SIGNED(0)
  ) u_norm0 (
      .res_dec  (1'b1),
      .res_value(res_norm0),
      .res_out  (res_norm0_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (COEF_W),
      .SIGNED(0)
  ) u_norm1 (
      .res_dec  (1'b1),
      .res_value(res_norm1),
      .res_out  (res_norm1_r),
      .res_mod3 ()
  );

  genvar k;
  generate
    for (k = 0; k < NMULT; k = k + 1) begin : g_mult
      rdq_res #(
          .WIDTH (MW),
          .SIGNED(0)
      ) u_mult (
          .res_dec  (1'b1),
          .res_value(res_mult[k*MW+:MW]),
          .res_out  (res_mult_r[4*k+:4]),
          .res_mod3 ()
      );
    end
  endgenerate

  reg [3:0] res_rem_t2;
  reg res_neg_t2;
  reg [3:0] res_norm0_t2;
  reg [3:0] res_norm1_t2;
  reg [4*NMULT-1:0] res_mult_t2;

  always @(posedge clk) begin
    if (res_tail) begin
      res_rem_t2   <= res_rem_r;
      res_neg_t2   <= res_rem_neg_tl;
      res_norm0_t2 <= res_norm0_r;
      res_norm1_t2 <= res_norm1_r;
      res_mult_t2  <= res_mult_r;
    end
  end

  // ===========================================================================
  // Tail, second cycle: held operand compare and quotient
  // ===========================================================================
  // Multiple k must be k times the divisor. A square root leaves the
  // second operand unused, and its normalize shift may drop digits, so only
  // the radicand is compared then.
  wire [4*NMULT-1:0] res_mult_want;
  wire [  NMULT-1:0] res_mult_bad;

  generate
    for (k = 0; k < NMULT; k = k + 1) begin : g_want
      localparam [3:0] FACTOR = k + 1;
      rdq_res_mul u_want (
          .res_dec(1'b1),
          .res_a  (res_cap1),
          .res_b  (FACTOR),
          .res_out(res_mult_want[4*k+:4])
      );
      assign res_mult_bad[k] = res_mult_t2[4*k+:4] != res_mult_want[4*k+:4];
    end
  endgenerate

  wire res_held_bad = (res_norm0_t2 != res_cap0) |
      (~res_sqrt & ((res_norm1_t2 != res_cap1) | (|res_mult_bad)));

  wire [3:0] res_quo_r;

  rdq_res #(
      .WIDTH (QW),
      .SIGNED(0)
  ) u_quo (
      .res_dec  (1'b1),
      .res_value(res_quo_t2),
      .res_out  (res_quo_r),
      .res_mod3 ()
  );

  reg res_live_e4;
  reg res_sqrt_e4;
  reg res_neg_e4;
  reg res_held_bad_e4;
  reg [3:0] res_quo_e4;
  reg [3:0] res_rem_e4;
  reg [3:0] res_x_e4;
  reg [3:0] res_d_e4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_live_e4 <= 1'b0;
    end else begin
      res_live_e4 <= res_fire & res_judge;
    end
  end

  always @(posedge clk) begin
    if (res_fire) begin
      res_sqrt_e4     <= res_sqrt;
      res_neg_e4      <= res_neg_t2;
      res_held_bad_e4 <= res_held_bad;
      res_quo_e4      <= res_quo_r;
      res_rem_e4      <= res_rem_t2;
      res_x_e4        <= res_cap0;
      res_d_e4        <= res_cap1;
    end
  end

  // ===========================================================================
  // E4: divide and root relations
  // ===========================================================================
  // The recurrence runs on the uncorrected quotient, one unit above the
  // selected one when the remainder is negative. Every power of ten is 1
  // modulo 9, so x = r + d q for a divide and x = r + q q for a root.
  wire [3:0] res_qraw;
  wire [3:0] res_prod;
  wire [3:0] res_sum;

  rdq_res #(
      .WIDTH (8),
      .SIGNED(0)
  ) u_qraw (
      .res_dec  (1'b1),
      .res_value({3'd0, res_neg_e4, res_quo_e4}),
      .res_out  (res_qraw),
      .res_mod3 ()
  );

  rdq_res_mul u_prod (
      .res_dec(1'b1),
      .res_a  (res_sqrt_e4 ? res_qraw : res_d_e4),
      .res_b  (res_qraw),
      .res_out(res_prod)
  );

  rdq_res #(
      .WIDTH (8),
      .SIGNED(0)
  ) u_sum (
      .res_dec  (1'b1),
      .res_value({res_prod, res_rem_e4}),
      .res_out  (res_sum),
      .res_mod3 ()
  );

  wire res_bad_e4 = res_held_bad_e4 | (res_sum != res_x_e4);

  // ===========================================================================
  // E5 and E6
  // ===========================================================================
  reg  res_bad_e5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_bad_e5 <= 1'b0;
      res_chk_e6 <= 1'b0;
    end else begin
      res_bad_e5 <= res_live_e4 & res_bad_e4 & ~res_cancel;
      res_chk_e6 <= res_bad_e5 & ~res_cancel;
    end
  end

endmodule
