// ============================================================================
// rdq_bdiv_res.v : residue check of the binary divide and root
// ============================================================================
module rdq_bdiv_res (
    clk,
    rst_n,
    res_start_e2,
    res_nsig0_e2,
    res_nsig1_e2,
    res_wide_e2,
    res_first_e2,
    res_step,
    res_step_odd,
    res_digit_pos,
    res_digit_neg,
    res_digit_two,
    res_pretail,
    res_tail,
    res_finish,
    res_cancel,
    res_judge,
    res_sqrt,
    res_d,
    res_ws,
    res_wc,
    res_rem_neg,
    res_q,
    res_qm,
    res_chk_e6
);

  localparam integer SIG_W = 113;
  localparam integer W = 118;
  localparam integer FRAC = 116;

  input wire clk;
  input wire rst_n;
  input wire res_start_e2;
  input wire [SIG_W-1:0] res_nsig0_e2;
  input wire [SIG_W-1:0] res_nsig1_e2;
  input wire res_wide_e2;
  input wire [4:0] res_first_e2;
  input wire res_step;
  input wire res_step_odd;
  input wire res_digit_pos;
  input wire res_digit_neg;
  input wire res_digit_two;
  input wire res_pretail;
  input wire res_tail;
  input wire res_finish;
  input wire res_cancel;
  input wire res_judge;
  input wire res_sqrt;
  input wire [W-1:0] res_d;
  input wire [W-1:0] res_ws;
  input wire [W-1:0] res_wc;
  input wire res_rem_neg;
  input wire [FRAC-1:0] res_q;
  input wire [FRAC-1:0] res_qm;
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
  // residue unchanged. The reference residue is taken in E2 from the
  // unpacked significand, ahead of the register, so that a flip in the
  // first step, which reads it, differs from it. The tree reads the
  // register in the tail and the significand in every other cycle, with a
  // select registered in the cycle before, so that no decode sits in front
  // of the 118-bit select. A square root never reads the register, so it is
  // compared only for a divide.
  reg res_read_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_read_held <= 1'b0;
    end else begin
      res_read_held <= res_pretail & ~res_cancel;
    end
  end

  wire [3:0] res_d_r;

  rdq_res #(
      .WIDTH (W),
      .SIGNED(0)
  ) u_d (
      .res_dec  (1'b0),
      .res_value(res_read_held ? res_d : {5'd0, res_nsig1_e2}),
      .res_out  (res_d_r),
      .res_mod3 ()
  );

  reg [3:0] res_cap1;

  always @(posedge clk) begin
    if (res_start_e2) begin
      res_cap1 <= res_d_r;
    end
  end

  // ===========================================================================
  // Running quotient residue
  // ===========================================================================
  // The digit of step c lands at bit 114 - 2c of the quotient or root, which
  // weighs 4 modulo 15 for an even c and 1 for an odd one. A digit -1 or -2
  // is taken as its ones' complement, 14 or 13. The digits are taken one
  // cycle after their step, off the step's critical path. The sum starts in
  // E2 at the root's first estimate k, which stands at bit 112 and so
  // weighs 1, or at 0 for a divide. It stays in place until the next
  // operation's E2, after E4.
  reg res_digit_live;
  reg res_digit_odd;
  reg res_digit_neg_q;
  reg [1:0] res_digit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_digit_live <= 1'b0;
    end else begin
      res_digit_live <= res_step;
    end
  end

  always @(posedge clk) begin
    if (res_step) begin
      res_digit_odd   <= res_step_odd;
      res_digit_neg_q <= res_digit_neg;
      res_digit_q     <= {2{res_digit_pos | res_digit_neg}} & {res_digit_two, ~res_digit_two};
    end
  end

  wire [3:0] res_digit_r = res_digit_neg_q ? ~{2'b00, res_digit_q} : {2'b00, res_digit_q};
  wire [3:0] res_digit_w;

  rdq_res_mul u_digit (
      .res_dec(1'b0),
      .res_a  (res_digit_r),
      .res_b  (res_digit_odd ? 4'd1 : 4'd4),
      .res_out(res_digit_w)
  );

  wire [3:0] res_run_next;
  reg  [3:0] res_run;

  rdq_res #(
      .WIDTH (8),
      .SIGNED(0)
  ) u_run (
      .res_dec  (1'b0),
      .res_value(res_start_e2 ? {3'd0, res_first_e2} : {res_digit_w, res_run}),
      .res_out  (res_run_next),
      .res_mod3 ()
  );

  always @(posedge clk) begin
    if (res_start_e2 | res_digit_live) begin
      res_run <= res_run_next;
    end
  end

  // ===========================================================================
  // Tail: remainder and quotient
  // ===========================================================================
  // The resolved remainder ws + wc is a 118-bit two's complement word. Its
  // top bit weighs -2^117, which is 11 modulo 15, and the carry out of the
  // sum, 2^118, is 11 as well. Its residue is taken from those of ws and wc
  // and the two top bits, and the quotient's from those of Q and QM, so
  // that the trees run from the registers beside the carry chain that
  // gives the sign instead of after it.
  wire [3:0] res_ws_r;
  wire [3:0] res_wc_r;
  wire [3:0] res_q_r;
  wire [3:0] res_qm_r;
  wire [3:0] res_x_r;

  rdq_res #(
      .WIDTH (W),
      .SIGNED(0)
  ) u_ws (
      .res_dec  (1'b0),
      .res_value(res_ws),
      .res_out  (res_ws_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (W),
      .SIGNED(0)
  ) u_wc (
      .res_dec  (1'b0),
      .res_value(res_wc),
      .res_out  (res_wc_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (FRAC),
      .SIGNED(0)
  ) u_q (
      .res_dec  (1'b0),
      .res_value(res_q),
      .res_out  (res_q_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (FRAC),
      .SIGNED(0)
  ) u_qm (
      .res_dec  (1'b0),
      .res_value(res_qm),
      .res_out  (res_qm_r),
      .res_mod3 ()
  );

  // Carry into and out of the top bit of ws + wc
  wire res_top_in = res_rem_neg ^ res_ws[W-1] ^ res_wc[W-1];
  wire res_top_out = (res_ws[W-1] & res_wc[W-1]) | (res_top_in & (res_ws[W-1] | res_wc[W-1]));
  wire [5:0] res_rem_total = {2'd0, res_ws_r} + {2'd0, res_wc_r} + (res_rem_neg ? 6'd11 : 6'd0) +
      (res_top_out ? 6'd11 : 6'd0);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] res_rem_mod = (res_rem_total >= 6'd45) ? res_rem_total - 6'd45 :
      (res_rem_total >= 6'd30) ? res_rem_total - 6'd30 :
      (res_rem_total >= 6'd15) ? res_rem_total - 6'd15 : res_rem_total;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] res_rem_r = res_rem_mod[3:0];
  wire [3:0] res_quot_r = res_rem_neg ? res_qm_r : res_q_r;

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
  // quotient, one unit above the selected one when w is negative. q is also
  // compared with the running sum of its digits, which sees a change that
  // the relation hides when d, or 2q plus the change for a root, is 0
  // modulo 15.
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

  wire res_bad_e4 = res_held_bad_e4 | (res_sum != res_x_e4) | (res_qraw != res_run);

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
