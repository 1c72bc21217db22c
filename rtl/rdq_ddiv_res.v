// ============================================================================
// rdq_ddiv_res.v : residue check of the decimal divide and root
// ============================================================================
module rdq_ddiv_res (
    clk,
    rst_n,
    res_start_e2,
    res_coef0_e2,
    res_coef1_e2,
    res_setup,
    res_pretail,
    res_tail,
    res_fire,
    res_cancel,
    res_judge,
    res_sqrt,
    res_norm0,
    res_norm1,
    res_first,
    res_step,
    res_digit_neg,
    res_digit,
    res_digit_m,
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
  localparam integer NTREE = 3;
  localparam integer HALF_W = 4 * ((MDIG + 1) / 2);
  localparam integer RW = 148;
  localparam integer QW = 144;

  input wire clk;
  input wire rst_n;
  input wire res_start_e2;
  input wire [COEF_W-1:0] res_coef0_e2;
  input wire [COEF_W-1:0] res_coef1_e2;
  input wire res_setup;
  input wire res_pretail;
  input wire res_tail;
  input wire res_fire;
  input wire res_cancel;
  input wire res_judge;
  input wire res_sqrt;
  input wire [COEF_W-1:0] res_norm0;
  input wire [COEF_W-1:0] res_norm1;
  input wire [3:0] res_first;
  input wire res_step;
  input wire res_digit_neg;
  input wire [3:0] res_digit;
  input wire [3:0] res_digit_m;
  input wire [NMULT*MW-1:0] res_mult;
  input wire [RW-1:0] res_rem_tl;
  input wire res_rem_neg_tl;
  input wire [QW-1:0] res_quo_t2;
  output reg res_chk_e6;

  // ===========================================================================
  // Held operands
  // ===========================================================================
  // The normalized operands stay in their E3 registers for the whole
  // operation and are read in the setup cycle only. Their reference residues
  // are taken in E2 from the unpacked coefficients, ahead of those
  // registers, so that a flip in the setup cycle differs from them. A digit
  // shift keeps a residue modulo 9, so the normalize shift needs no
  // correction. The compare takes the residues of the registers in the
  // first tail cycle, and the references those of the coefficients in every
  // other cycle. The select is a flop set in the cycle before, because the
  // tail decode does not fit in front of it. Registers and coefficients
  // have trees of their own and the select picks their residues, because
  // the select spread over 272 inputs ahead of one tree does not fit one
  // cycle either. The first tail cycle
  // always comes before the next operation's E2. The references move to the
  // held copies in the setup cycle, because the next operation's E2 can fall
  // in this one's E4, while the multiple compares still read the divisor
  // residue in E5.
  reg res_read_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_read_held <= 1'b0;
    end else begin
      res_read_held <= res_pretail & ~res_cancel;
    end
  end

  wire [3:0] res_held0_r;
  wire [3:0] res_held1_r;
  wire [3:0] res_coef0_r;
  wire [3:0] res_coef1_r;

  rdq_res #(
      .WIDTH (COEF_W),
      .SIGNED(0)
  ) u_norm0 (
      .res_dec  (1'b1),
      .res_value(res_norm0),
      .res_out  (res_held0_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (COEF_W),
      .SIGNED(0)
  ) u_norm1 (
      .res_dec  (1'b1),
      .res_value(res_norm1),
      .res_out  (res_held1_r),
      .res_mod3 ()
  );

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

  wire [3:0] res_norm0_r = res_read_held ? res_held0_r : res_coef0_r;
  wire [3:0] res_norm1_r = res_read_held ? res_held1_r : res_coef1_r;

  reg  [3:0] res_ref0;
  reg  [3:0] res_ref1;

  always @(posedge clk) begin
    if (res_start_e2) begin
      res_ref0 <= res_norm0_r;
      res_ref1 <= res_norm1_r;
    end
  end

  reg [3:0] res_cap0;
  reg [3:0] res_cap1;

  always @(posedge clk) begin
    if (res_setup) begin
      res_cap0 <= res_ref0;
      res_cap1 <= res_ref1;
    end
  end

  // ===========================================================================
  // Running quotient residue
  // ===========================================================================
  // Every power of ten is 1 modulo 9, so each selected digit adds to the
  // residue wherever it lands in the quotient or root. A digit -k is
  // written as 10 - k into the quotient and as 9 - k into the quotient less
  // one, and the latter is its residue. The digits are taken one cycle
  // after their step, off the step's critical path. The sum starts at the
  // root's first digit, or at 0 for a divide, and stays in place until the
  // next setup, after E4.
  reg res_digit_live;
  reg res_digit_neg_q;
  reg [3:0] res_digit_q;
  reg [3:0] res_digit_m_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_digit_live <= 1'b0;
    end else begin
      res_digit_live <= res_step;
    end
  end

  // Kept apart from the divider's equal flops, which synthesis would merge
  (* dont_touch = "true" *)
  always @(posedge clk) begin
    if (res_step) begin
      res_digit_neg_q <= res_digit_neg;
      res_digit_q     <= res_digit;
      res_digit_m_q   <= res_digit_m;
    end
  end

  wire [3:0] res_digit_r = res_digit_neg_q ? res_digit_m_q : res_digit_q;
  wire [3:0] res_run_next;
  reg  [3:0] res_run;

  rdq_res #(
      .WIDTH (8),
      .SIGNED(0)
  ) u_run (
      .res_dec  (1'b1),
      .res_value(res_setup ? {4'd0, res_first} : {res_digit_r, res_run}),
      .res_out  (res_run_next),
      .res_mod3 ()
  );

  always @(posedge clk) begin
    if (res_setup | res_digit_live) begin
      res_run <= res_run_next;
    end
  end

  // ===========================================================================
  // Divisor multiples
  // ===========================================================================
  // Three trees take three multiples each, in the two tail cycles and E4,
  // when the steps no longer read them, and each compare follows one cycle
  // later. Multiple k must be k times the divisor. The next operation loads
  // the multiples and the divisor residue at the end of E5 at the earliest.
  // Each tree is split in two halves with a register between, and the
  // one-hot group select comes from flops, because a whole tree behind the
  // 420-input mux does not fit one cycle.
  reg [NTREE-1:0] res_group;
  reg [1:0] res_compare;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_group   <= {NTREE{1'b0}};
      res_compare <= 2'b00;
    end else begin
      res_group   <= {res_fire, res_tail, res_pretail};
      res_compare <= res_group[2:1];
    end
  end

  wire [NTREE-1:0] res_group_bad;

  genvar t;
  generate
    for (t = 0; t < NTREE; t = t + 1) begin : g_group
      localparam [3:0] FIRST = t + 1;
      localparam [3:0] SECOND = t + 4;
      localparam [3:0] THIRD = t + 7;
      wire [MW-1:0] field = ({MW{res_group[0]}} & res_mult[t*MW+:MW]) |
          ({MW{res_group[1]}} & res_mult[(3+t)*MW+:MW]) |
          ({MW{res_group[2]}} & res_mult[(6+t)*MW+:MW]);
      wire [3:0] factor = res_compare[1] ? THIRD : res_compare[0] ? SECOND : FIRST;
      // The halves split on a digit boundary, 18 digits low and 17 high
      wire [3:0] low;
      wire [3:0] high;
      wire [3:0] got;
      wire [3:0] want;
      reg [7:0] halves;

      rdq_res #(
          .WIDTH (HALF_W),
          .SIGNED(0)
      ) u_low (
          .res_dec  (1'b1),
          .res_value(field[HALF_W-1:0]),
          .res_out  (low),
          .res_mod3 ()
      );

      rdq_res #(
          .WIDTH (MW - HALF_W),
          .SIGNED(0)
      ) u_high (
          .res_dec  (1'b1),
          .res_value(field[MW-1:HALF_W]),
          .res_out  (high),
          .res_mod3 ()
      );

      always @(posedge clk) begin
        halves <= {high, low};
      end

      rdq_res #(
          .WIDTH (8),
          .SIGNED(0)
      ) u_mult (
          .res_dec  (1'b1),
          .res_value(halves),
          .res_out  (got),
          .res_mod3 ()
      );

      rdq_res_mul u_want (
          .res_dec(1'b1),
          .res_a  (res_cap1),
          .res_b  (factor),
          .res_out(want)
      );

      assign res_group_bad[t] = got != want;
    end
  endgenerate

  wire res_mult_bad = |res_group_bad;

  // ===========================================================================
  // Tail, first cycle: remainder
  // ===========================================================================
  // The resolved remainder is held modulo 10^37 and lies within 21 of zero
  // in units of digit 34, so digit 36 is 9 exactly when it is negative.
  // Taken as a signed field it has the residue of the true remainder.
  wire [3:0] res_rem_r;

  rdq_res #(
      .WIDTH (RW),
      .SIGNED(1)
  ) u_rem (
      .res_dec  (1'b1),
      .res_value(res_rem_tl),
      .res_out  (res_rem_r),
      .res_mod3 ()
  );

  // The check keeps its own copy of the remainder sign, so that a flip of
  // the divider's copy, which picks the quotient, fails the relation. A
  // square root leaves the second operand unused, and its normalize shift
  // may drop digits, so only the radicand is compared then.
  reg [3:0] res_rem_t2;
  reg res_neg_t2;
  reg res_held_bad_t2;

  (* dont_touch = "true" *)
  always @(posedge clk) begin
    if (res_tail) begin
      res_rem_t2 <= res_rem_r;
      res_neg_t2 <= res_rem_neg_tl;
      res_held_bad_t2 <= (res_norm0_r != res_cap0) | (~res_sqrt & (res_norm1_r != res_cap1));
    end
  end

  // ===========================================================================
  // Tail, second cycle: quotient
  // ===========================================================================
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
      res_held_bad_e4 <= res_held_bad_t2 | (~res_sqrt & res_mult_bad);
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
  // modulo 9, so x = r + d q for a divide and x = r + q q for a root. The
  // quotient is also compared with the running sum of its digits, which
  // sees a quotient change that the relation hides when d, or 2q plus the
  // change for a root, is 0 modulo 9.
  // The relation is compared as d q = x - r, or q q = x - r, so that the
  // difference forms from flops beside the product instead of after it. An
  // x above 8 fails as it did against a reduced sum.
  wire [4:0] res_qraw_sum = {1'b0, res_quo_e4} + {4'd0, res_neg_e4};
  wire [3:0] res_qraw = (res_qraw_sum >= 5'd9) ? res_qraw_sum[3:0] - 4'd9 : res_qraw_sum[3:0];
  wire [4:0] res_diff = {1'b0, res_x_e4} + 5'd18 - {1'b0, res_rem_e4};
  wire [4:0] res_want = (res_diff >= 5'd18) ? res_diff - 5'd18 :
      (res_diff >= 5'd9) ? res_diff - 5'd9 : res_diff;
  wire res_x_over = res_x_e4 >= 4'd9;
  wire [3:0] res_prod;

  rdq_res_mul u_prod (
      .res_dec(1'b1),
      .res_a  (res_sqrt_e4 ? res_qraw : res_d_e4),
      .res_b  (res_qraw),
      .res_out(res_prod)
  );

  wire res_bad_e4 = res_held_bad_e4 | res_x_over | ({1'b0, res_prod} != res_want) |
      (res_qraw != res_run);

  // ===========================================================================
  // E5 and E6
  // ===========================================================================
  // The compares of the second and third multiple groups come in E4 and E5
  reg res_bad_e5;
  reg res_live_e5;
  reg res_sqrt_e5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_bad_e5  <= 1'b0;
      res_live_e5 <= 1'b0;
      res_chk_e6  <= 1'b0;
    end else begin
      res_bad_e5  <= res_live_e4 & (res_bad_e4 | (~res_sqrt_e4 & res_mult_bad)) & ~res_cancel;
      res_live_e5 <= res_live_e4 & ~res_cancel;
      res_chk_e6  <= (res_bad_e5 | (res_live_e5 & ~res_sqrt_e5 & res_mult_bad)) & ~res_cancel;
    end
  end

  always @(posedge clk) begin
    res_sqrt_e5 <= res_sqrt_e4;
  end

endmodule
