// ============================================================================
// rdq_dmul_res.v : residue checks of the decimal product and FMA fold
// ============================================================================
module rdq_dmul_res (
    clk,
    rst_n,
    iss_flush,
    res_load,
    res_mcand,
    res_mplr,
    res_run,
    res_digit,
    res_rest,
    res_take_y,
    res_last_run,
    res_last,
    res_fma,
    res_fold_out,
    res_valid_e4,
    res_x1,
    res_x2,
    res_x3,
    res_x4,
    res_x5,
    res_x6,
    res_x7,
    res_x8,
    res_x9,
    res_acc_sum,
    res_acc_carry,
    res_low,
    res_ystar,
    res_clamp,
    res_prod_nz,
    res_sub,
    res_cout,
    res_mag,
    res_node_diff,
    res_chk_e6
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer RES_DIG_BITS = 4;
  localparam integer RES_LANE_DIG = RDQ_DIG34 + 1;
  localparam integer RES_LANE_W = RES_DIG_BITS * RES_LANE_DIG;
  localparam integer RES_FLD_DIG = 3 * RDQ_DIG34 + 2;
  localparam integer RES_FLD_W = RES_DIG_BITS * RES_FLD_DIG;
  localparam integer RES_TOP_W = RES_FLD_W - 2 * RES_LANE_W;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire iss_flush;

  input wire res_load;
  input wire [RDQ_COEF_W-1:0] res_mcand;
  input wire [RDQ_COEF_W-1:0] res_mplr;
  input wire res_run;
  input wire [RES_DIG_BITS-1:0] res_digit;
  input wire [RDQ_COEF_W-1:0] res_rest;

  input wire res_take_y;
  input wire res_last_run;
  input wire res_last;
  input wire res_fma;
  input wire res_fold_out;
  input wire res_valid_e4;

  input wire [RES_LANE_W-1:0] res_x1;
  input wire [RES_LANE_W-1:0] res_x2;
  input wire [RES_LANE_W-1:0] res_x3;
  input wire [RES_LANE_W-1:0] res_x4;
  input wire [RES_LANE_W-1:0] res_x5;
  input wire [RES_LANE_W-1:0] res_x6;
  input wire [RES_LANE_W-1:0] res_x7;
  input wire [RES_LANE_W-1:0] res_x8;
  input wire [RES_LANE_W-1:0] res_x9;
  input wire [RDQ_COEF_W-1:0] res_acc_sum;
  input wire [RDQ_DIG34-1:0] res_acc_carry;
  input wire [RDQ_COEF_W-1:0] res_low;

  input wire [RES_FLD_W-1:0] res_ystar;
  input wire res_clamp;
  input wire res_prod_nz;
  input wire res_sub;
  input wire res_cout;
  input wire [RES_FLD_W-1:0] res_mag;
  input wire res_node_diff;

  output reg [1:0] res_chk_e6;

  genvar digit;

  // ===========================================================================
  // Schedule
  // ===========================================================================
  // Four trees of 35 digits are shared in time. Lanes 0 and 1 take the
  // operands in the load cycle, which can be the second or third cycle after
  // the last iteration, so after it they only serve cycles that a load
  // cannot meet. The multiples are read from the cycle of their last use
  // until the next load overwrites them.
  //
  //   cycle                 lane 0     lane 1     lane 2   lane 3
  //   load                  mcand      mplr       -        -
  //   last - 2, FMA only    ystar lo   ystar mid  -        ystar hi
  //   last - 1              x1         x2         x4       x5
  //   last                  acc sum    low        x8       x3
  //   last + 1              -          -          x6       x7
  //   last + 2              -          -          x9       -
  //   last + 3, FMA only    sum lo     sum mid    -        sum hi
  reg res_post1;
  reg res_post2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_post1 <= 1'b0;
      res_post2 <= 1'b0;
    end else begin
      res_post1 <= res_last & ~iss_flush;
      res_post2 <= res_post1 & ~iss_flush;
    end
  end

  wire res_sel_y = res_take_y & res_fma;
  wire res_sel_m = res_fold_out & res_fma;

  // ---------------------------------------------------------------------------
  // Lane inputs
  // ---------------------------------------------------------------------------
  wire [RES_LANE_W-1:0] res_pad_mcand = {{RES_DIG_BITS{1'b0}}, res_mcand};
  wire [RES_LANE_W-1:0] res_pad_mplr = {{RES_DIG_BITS{1'b0}}, res_mplr};
  wire [RES_LANE_W-1:0] res_pad_acc = {{RES_DIG_BITS{1'b0}}, res_acc_sum};
  wire [RES_LANE_W-1:0] res_pad_low = {{RES_DIG_BITS{1'b0}}, res_low};
  wire [RES_LANE_W-1:0] res_y_hi = {
    {(RES_LANE_W - RES_TOP_W) {1'b0}}, res_ystar[RES_FLD_W-1-:RES_TOP_W]
  };
  wire [RES_LANE_W-1:0] res_m_hi = {
    {(RES_LANE_W - RES_TOP_W) {1'b0}}, res_mag[RES_FLD_W-1-:RES_TOP_W]
  };

  wire [RES_LANE_W-1:0] res_lane0 = ({RES_LANE_W{res_load}} & res_pad_mcand) |
      ({RES_LANE_W{res_sel_y}} & res_ystar[0+:RES_LANE_W]) |
      ({RES_LANE_W{res_last_run}} & res_x1) |
      ({RES_LANE_W{res_last}} & res_pad_acc) |
      ({RES_LANE_W{res_sel_m}} & res_mag[0+:RES_LANE_W]);

  wire [RES_LANE_W-1:0] res_lane1 = ({RES_LANE_W{res_load}} & res_pad_mplr) |
      ({RES_LANE_W{res_sel_y}} & res_ystar[RES_LANE_W+:RES_LANE_W]) |
      ({RES_LANE_W{res_last_run}} & res_x2) |
      ({RES_LANE_W{res_last}} & res_pad_low) |
      ({RES_LANE_W{res_sel_m}} & res_mag[RES_LANE_W+:RES_LANE_W]);

  wire [RES_LANE_W-1:0] res_lane2 = ({RES_LANE_W{res_last_run}} & res_x4) |
      ({RES_LANE_W{res_last}} & res_x8) |
      ({RES_LANE_W{res_post1}} & res_x6) |
      ({RES_LANE_W{res_post2}} & res_x9);

  wire [RES_LANE_W-1:0] res_lane3 = ({RES_LANE_W{res_sel_y}} & res_y_hi) |
      ({RES_LANE_W{res_last_run}} & res_x5) |
      ({RES_LANE_W{res_last}} & res_x3) |
      ({RES_LANE_W{res_post1}} & res_x7) |
      ({RES_LANE_W{res_sel_m}} & res_m_hi);

  // ---------------------------------------------------------------------------
  // Lane trees
  // ---------------------------------------------------------------------------
  wire [3:0] res_r0;
  wire [3:0] res_r1;
  wire [3:0] res_r2;
  wire [3:0] res_r3;
  wire [3:0] res_rc;

  /* verilator lint_off PINCONNECTEMPTY */
  rdq_res #(
      .WIDTH(RES_LANE_W)
  ) u_lane0 (
      .res_dec  (1'b1),
      .res_value(res_lane0),
      .res_out  (res_r0),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH(RES_LANE_W)
  ) u_lane1 (
      .res_dec  (1'b1),
      .res_value(res_lane1),
      .res_out  (res_r1),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH(RES_LANE_W)
  ) u_lane2 (
      .res_dec  (1'b1),
      .res_value(res_lane2),
      .res_out  (res_r2),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH(RES_LANE_W)
  ) u_lane3 (
      .res_dec  (1'b1),
      .res_value(res_lane3),
      .res_out  (res_r3),
      .res_mod3 ()
  );

  // Each saved carry weighs one in its digit
  wire [RDQ_COEF_W-1:0] res_carry_digits;

  generate
    for (digit = 0; digit < RDQ_DIG34; digit = digit + 1) begin : g_carry
      assign res_carry_digits[digit*RES_DIG_BITS+:RES_DIG_BITS] = {3'b000, res_acc_carry[digit]};
    end
  endgenerate

  rdq_res #(
      .WIDTH(RDQ_COEF_W)
  ) u_carry (
      .res_dec  (1'b1),
      .res_value(res_carry_digits),
      .res_out  (res_rc),
      .res_mod3 ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Lane registers
  // ---------------------------------------------------------------------------
  // The lane residues are compared in the next cycle, because a tree and a
  // compare do not fit one cycle. Only the last multiple of a multiply is
  // compared straight from its tree, which needs no compare with a residue.
  reg [3:0] res_r0_q;
  reg [3:0] res_r1_q;
  reg [3:0] res_r2_q;
  reg [3:0] res_r3_q;
  reg [3:0] res_rc_q;
  reg res_load_q;
  reg res_sel_y_q;
  reg res_last_run_q;
  reg res_last_q;
  reg res_post1_q;
  reg res_sel_m_q;

  always @(posedge clk) begin
    res_r0_q <= res_r0;
    res_r1_q <= res_r1;
    res_r2_q <= res_r2;
    res_r3_q <= res_r3;
    res_rc_q <= res_rc;
  end

  // Kept apart from the multiplier's equal control flops, which synthesis
  // would merge with them
  (* dont_touch = "true" *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_load_q     <= 1'b0;
      res_sel_y_q    <= 1'b0;
      res_last_run_q <= 1'b0;
      res_last_q     <= 1'b0;
      res_post1_q    <= 1'b0;
      res_sel_m_q    <= 1'b0;
    end else begin
      res_load_q     <= res_load;
      res_sel_y_q    <= res_sel_y & ~iss_flush;
      res_last_run_q <= res_last_run & ~iss_flush;
      res_last_q     <= res_last & ~iss_flush;
      res_post1_q    <= res_post1 & ~iss_flush;
      res_sel_m_q    <= res_sel_m & ~iss_flush;
    end
  end

  // ===========================================================================
  // Operand residues and multiplier digits
  // ===========================================================================
  // The digit taken in the load cycle starts the sum of the digits used
  reg  [3:0] res_a;
  reg  [3:0] res_b;
  reg  [3:0] res_used;

  wire [3:0] res_used_next;

  always @(posedge clk) begin
    if (res_load_q) begin
      res_a <= res_r0_q;
      res_b <= res_r1_q;
    end
  end

  always @(posedge clk) begin
    if (res_load) res_used <= res_mplr[RES_DIG_BITS-1:0];
    else if (res_run) res_used <= res_used_next;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  rdq_res #(
      .WIDTH(8)
  ) u_used (
      .res_dec  (1'b1),
      .res_value({res_used, res_digit}),
      .res_out  (res_used_next),
      .res_mod3 ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Expected residues
  // ---------------------------------------------------------------------------
  wire [3:0] res_prod;
  wire [3:0] res_k2;
  wire [3:0] res_k3;
  wire [3:0] res_k4;
  wire [3:0] res_k5;
  wire [3:0] res_k6;
  wire [3:0] res_k7;
  wire [3:0] res_k8;

  rdq_res_mul u_prod (
      .res_dec(1'b1),
      .res_a  (res_a),
      .res_b  (res_b),
      .res_out(res_prod)
  );

  rdq_res_mul u_k2 (
      .res_dec(1'b1),
      .res_a  (res_a),
      .res_b  (4'd2),
      .res_out(res_k2)
  );

  rdq_res_mul u_k3 (
      .res_dec(1'b1),
      .res_a  (res_a),
      .res_b  (4'd3),
      .res_out(res_k3)
  );

  rdq_res_mul u_k4 (
      .res_dec(1'b1),
      .res_a  (res_a),
      .res_b  (4'd4),
      .res_out(res_k4)
  );

  rdq_res_mul u_k5 (
      .res_dec(1'b1),
      .res_a  (res_a),
      .res_b  (4'd5),
      .res_out(res_k5)
  );

  rdq_res_mul u_k6 (
      .res_dec(1'b1),
      .res_a  (res_a),
      .res_b  (4'd6),
      .res_out(res_k6)
  );

  rdq_res_mul u_k7 (
      .res_dec(1'b1),
      .res_a  (res_a),
      .res_b  (4'd7),
      .res_out(res_k7)
  );

  rdq_res_mul u_k8 (
      .res_dec(1'b1),
      .res_a  (res_a),
      .res_b  (4'd8),
      .res_out(res_k8)
  );

  // ---------------------------------------------------------------------------
  // Product
  // ---------------------------------------------------------------------------
  // Neither the accumulator nor the low digits wrap: the top position of
  // each sum takes only a multiple digit of at most 8, and the low digits
  // only drop zeros.
  wire [3:0] res_product;

  /* verilator lint_off PINCONNECTEMPTY */
  rdq_res #(
      .WIDTH(12)
  ) u_product (
      .res_dec  (1'b1),
      .res_value({res_r0_q, res_r1_q, res_rc_q}),
      .res_out  (res_product),
      .res_mod3 ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Product and held factor checks
  // ---------------------------------------------------------------------------
  // Every digit of the multiplier has been used by the last cycle, so its
  // register is then zero.
  wire res_bad_early = (res_r0_q != res_a) | (res_r1_q != res_k2) | (res_r2_q != res_k4) |
      (res_r3_q != res_k5);
  wire res_bad_digits = (res_used != res_b) | (|res_rest);
  wire res_bad_last = (res_product != res_prod) | (res_r2_q != res_k8) | (res_r3_q != res_k3);
  wire res_bad_post1 = (res_r2_q != res_k6) | (res_r3_q != res_k7);
  wire res_bad_post2 = |res_r2;

  wire res_mul_fail = (res_last_run_q & res_bad_early) | (res_last & res_bad_digits) |
      (res_last_q & res_bad_last);

  // Compared in the E5 cycle of a multiply
  wire res_mul_late = (res_post1_q & res_bad_post1) | (res_post2 & res_bad_post2);

  // ===========================================================================
  // FMA fold
  // ===========================================================================
  // The adder sees X and Y* = Y + 6 per digit, or 15 - Y for a difference.
  // Over 104 digits both forms add 3 to the residue of Y or of -Y. A sum is
  // X + Y. A difference is X - Y when sum + 1 carries out and the nines'
  // complement Y - X otherwise. So the magnitude is T = X + Y* + 6, or -T
  // for a complemented difference.
  wire [3:0] res_wide;
  wire [3:0] res_total;
  wire [3:0] res_negated;

  reg [3:0] res_y;
  reg [3:0] res_x;
  reg res_sub_q;
  reg res_cout_q;

  /* verilator lint_off PINCONNECTEMPTY */
  rdq_res #(
      .WIDTH(12)
  ) u_wide (
      .res_dec  (1'b1),
      .res_value({res_r0_q, res_r1_q, res_r3_q}),
      .res_out  (res_wide),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH(12)
  ) u_total (
      .res_dec  (1'b1),
      .res_value({res_x, res_y, 4'd6}),
      .res_out  (res_total),
      .res_mod3 ()
  );

  // 15 - T is 6 - T, so 3 more gives -T
  rdq_res #(
      .WIDTH(8)
  ) u_negated (
      .res_dec  (1'b1),
      .res_value({~res_total, 4'd3}),
      .res_out  (res_negated),
      .res_mod3 ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A clamped product is its sticky digit
  always @(posedge clk) begin
    if (res_sel_y_q) res_y <= res_wide;
    if (res_last & res_fma) res_x <= res_clamp ? {3'b000, res_prod_nz} : res_prod;
    if (res_post2 & res_fma) begin
      res_sub_q  <= res_sub;
      res_cout_q <= res_cout;
    end
  end

  wire [3:0] res_expect = (res_sub_q & ~res_cout_q) ? res_negated : res_total;

  wire res_fma_fail = (res_post2 & res_fma & res_node_diff) |
      (res_sel_m_q & (res_wide != res_expect));

  // ===========================================================================
  // Result
  // ===========================================================================
  // Every compare of an operation ends by its E5 cycle, and the next
  // operation's first compare comes much later, so one flag per check
  // collects them. A flush drops them.
  reg [1:0] res_fail;
  reg res_valid_e5;

  wire [1:0] res_fail_now = {res_fma_fail, res_mul_fail | res_mul_late};
  wire [1:0] res_fail_e5 = {1'b0, res_mul_late};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_fail     <= 2'b00;
      res_valid_e5 <= 1'b0;
      res_chk_e6   <= 2'b00;
    end else begin
      res_fail     <= (iss_flush | res_valid_e5) ? 2'b00 : res_fail | res_fail_now;
      res_valid_e5 <= res_valid_e4 & ~iss_flush;
      res_chk_e6   <= (res_valid_e5 & ~iss_flush) ? res_fail | res_fail_e5 : 2'b00;
    end
  end

endmodule
