// ============================================================================
// rdq_bdiv_res.v : residue check of the binary divide and root
// ============================================================================
module rdq_bdiv_res (
    clk,
    rst_n,
    res_start_e2,
    res_nsig0_e2,
    res_wide_e2,
    res_first,
    res_tail,
    res_finish,
    res_cancel,
    res_judge,
    res_sqrt,
    res_d,
    res_rem,
    res_rem_neg,
    res_quot,
    res_chk_e6
);

  localparam integer SIG_W = 113;
  localparam integer W = 118;
  localparam integer FRAC = 116;

  input wire clk;
  input wire rst_n;
  input wire res_start_e2;
  input wire [SIG_W-1:0] res_nsig0_e2;
  input wire res_wide_e2;
  input wire res_first;
  input wire res_tail;
  input wire res_finish;
  input wire res_cancel;
  input wire res_judge;
  input wire res_sqrt;
  input wire [W-1:0] res_d;
  input wire [W-1:0] res_rem;
  input wire res_rem_neg;
  input wire [FRAC-1:0] res_quot;
  output reg res_chk_e6;

  // ===========================================================================
  // E2: dividend or radicand
  // ===========================================================================
  // The first operand enters the remainder moved up 3 bits (res_wide_e2) or
  // 2, which multiplies its residue by 8 or 4.
  wire [3:0] res_nsig0_r;

  rdq_res #(
      .WIDTH (SIG_W),
      .SIGNED(0)
  ) u_nsig0 (
      .res_dec  (1'b0),
      .res_value(res_nsig0_e2),
      .res_out  (res_nsig0_r),
      .res_mod3 ()
  );

  reg [3:0] res_cap0;
  reg res_wide;

  always @(posedge clk) begin
    if (res_start_e2) begin
      res_cap0 <= res_nsig0_r;
      res_wide <= res_wide_e2;
    end
  end

  // ===========================================================================
  // Held divisor
  // ===========================================================================
  // The divisor register holds the significand 4 bits up, which leaves its
  // residue unchanged. Its residue is captured in the first step and taken
  // again in the tail. A square root never reads it, so it is compared only
  // for a divide.
  wire [3:0] res_d_r;

  rdq_res #(
      .WIDTH (W),
      .SIGNED(0)
  ) u_d (
      .res_dec  (1'b0),
      .res_value(res_d),
      .res_out  (res_d_r),
      .res_mod3 ()
  );

  reg [3:0] res_cap1;

  always @(posedge clk) begin
    if (res_first) begin
      res_cap1 <= res_d_r;
    end
  end

  // ===========================================================================
  // Tail: remainder and quotient
  // ===========================================================================
  // The resolved remainder is a 118-bit two's complement word. Its top bit
  // weighs -2^117, and 2^118 is 4 modulo 15, which the signed generator
  // takes into account.
  wire [3:0] res_rem_r;
  wire [3:0] res_quot_r;
  wire [3:0] res_x_r;

  rdq_res #(
      .WIDTH (W),
      .SIGNED(1)
  ) u_rem (
      .res_dec  (1'b0),
      .res_value(res_rem),
      .res_out  (res_rem_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (FRAC),
      .SIGNED(0)
  ) u_quot (
      .res_dec  (1'b0),
      .res_value(res_quot),
      .res_out  (res_quot_r),
      .res_mod3 ()
  );

  rdq_res_mul u_x (
      .res_dec(1'b0),
      .res_a  (res_cap0),
      .res_b  (res_wide ? 4'd8 : 4'd4),
      .res_out(res_x_r)
  );

  reg res_live_e4;
  reg res_sqrt_e4;
  reg res_neg_e4;
  reg res_held_bad_e4;
  reg [3:0] res_quot_e4;
  reg [3:0] res_rem_e4;
  reg [3:0] res_x_e4;
  reg [3:0] res_div_e4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_live_e4 <= 1'b0;
    end else begin
      res_live_e4 <= res_finish & res_judge;
    end
  end

  always @(posedge clk) begin
    if (res_tail) begin
      res_sqrt_e4     <= res_sqrt;
      res_neg_e4      <= res_rem_neg;
      res_held_bad_e4 <= ~res_sqrt & (res_d_r != res_cap1);
      res_quot_e4     <= res_quot_r;
      res_rem_e4      <= res_rem_r;
      res_x_e4        <= res_x_r;
      res_div_e4      <= res_cap1;
    end
  end

  // ===========================================================================
  // E4: divide and root relations
  // ===========================================================================
  // 58 radix-4 steps scale by 2^116, which is 1 modulo 15, so x = w + d q
  // for a divide and x = w + q q for a root, with q the uncorrected
  // quotient, one unit above the selected one when w is negative.
  wire [3:0] res_qraw;
  wire [3:0] res_prod;
  wire [3:0] res_sum;

  rdq_res #(
      .WIDTH (8),
      .SIGNED(0)
  ) u_qraw (
      .res_dec  (1'b0),
      .res_value({3'd0, res_neg_e4, res_quot_e4}),
      .res_out  (res_qraw),
      .res_mod3 ()
  );

  rdq_res_mul u_prod (
      .res_dec(1'b0),
      .res_a  (res_sqrt_e4 ? res_qraw : res_div_e4),
      .res_b  (res_qraw),
      .res_out(res_prod)
  );

  rdq_res #(
      .WIDTH (8),
      .SIGNED(0)
  ) u_sum (
      .res_dec  (1'b0),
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
