// ============================================================================
// rdq_ddiv_iter.v : one radix-10 quotient digit step
// ============================================================================
module rdq_ddiv_iter (
    iter_rem_dig,
    iter_rem_car,
    iter_mult,
    iter_thr_pos,
    iter_thr_neg,
    iter_quo,
    iter_quom,
    iter_rem_dig_next,
    iter_rem_car_next,
    iter_quo_next,
    iter_quom_next,
    iter_estimate,
    iter_digit_neg
);

  localparam integer RDIG = 37;
  localparam integer RW = 4 * RDIG;
  localparam integer MDIG = 35;
  localparam integer MW = 4 * MDIG;
  localparam integer NMULT = 9;
  localparam integer THR_W = 12;
  localparam integer EST_W = 15;
  localparam integer QDIG = 36;
  localparam integer QW = 4 * QDIG;

  input wire [RW-5:0] iter_rem_dig;
  input wire [RDIG-2:1] iter_rem_car;
  input wire [NMULT*MW-1:0] iter_mult;
  input wire [NMULT*THR_W-1:0] iter_thr_pos;
  input wire [(NMULT-1)*THR_W-1:0] iter_thr_neg;
  input wire [QW-5:0] iter_quo;
  input wire [QW-5:0] iter_quom;
  output wire [RW-1:0] iter_rem_dig_next;
  output wire [RDIG-1:1] iter_rem_car_next;
  output wire [QW-1:0] iter_quo_next;
  output wire [QW-1:0] iter_quom_next;
  output wire [EST_W-1:0] iter_estimate;
  output wire iter_digit_neg;

  // ---------------------------------------------------------------------------
  // Remainder estimate
  // ---------------------------------------------------------------------------
  // Digit i of the remainder has weight 10^(i-34). The estimate is ten times
  // the remainder in tenths, from digits and carries 35 to 32, modulo 10^4.
  // What it leaves out is below 0.12, and the true value lies in (-100, 100),
  // so a sum of 5000 or more stands for a negative value.
  wire [3:0] iter_e3 = iter_rem_dig[4*35+:4];
  wire [3:0] iter_e2 = iter_rem_dig[4*34+:4];
  wire [3:0] iter_e1 = iter_rem_dig[4*33+:4];
  wire [3:0] iter_e0 = iter_rem_dig[4*32+:4];

  wire [13:0] iter_est_sum = ({10'd0, iter_e3} + {13'd0, iter_rem_car[35]}) * 14'd1000 +
      ({10'd0, iter_e2} + {13'd0, iter_rem_car[34]}) * 14'd100 +
      ({10'd0, iter_e1} + {13'd0, iter_rem_car[33]}) * 14'd10 +
      {10'd0, iter_e0} + {13'd0, iter_rem_car[32]};
  wire iter_est_wrap = iter_est_sum >= 14'd5000;
  wire signed [EST_W-1:0] iter_est = iter_est_wrap ? $signed(
      {1'b0, iter_est_sum}
  ) - $signed(
      15'd10000
  ) : $signed(
      {1'b0, iter_est_sum}
  );

  assign iter_estimate = iter_est;

  // ---------------------------------------------------------------------------
  // Digit selection
  // ---------------------------------------------------------------------------
  // The digit set is -9 to 9. ge_pos[k] says q >= k and ge_neg[k] says
  // q >= -k, so the comparisons form a thermometer code.
  wire [NMULT:1] iter_ge_pos;
  wire [NMULT-1:1] iter_ge_neg;
  wire iter_ge_zero = iter_est >= -15'sd2;

  genvar k;
  generate
    for (k = 1; k <= NMULT; k = k + 1) begin : g_cmp
      wire signed [EST_W-1:0] thr_pos = {
        {(EST_W - THR_W) {iter_thr_pos[k*THR_W-1]}}, iter_thr_pos[(k-1)*THR_W+:THR_W]
      };
      assign iter_ge_pos[k] = iter_est >= thr_pos;
      if (k < NMULT) begin : g_neg
        wire signed [EST_W-1:0] thr_neg = {
          {(EST_W - THR_W) {iter_thr_neg[k*THR_W-1]}}, iter_thr_neg[(k-1)*THR_W+:THR_W]
        };
        assign iter_ge_neg[k] = iter_est >= thr_neg;
      end
    end
  endgenerate

  // One-hot magnitude
  wire [NMULT:1] iter_mag;
  wire iter_neg = ~iter_ge_zero;
  wire iter_pos = iter_ge_pos[1];

  assign iter_digit_neg = iter_neg;

  generate
    for (k = 1; k <= NMULT; k = k + 1) begin : g_mag
      wire sel_pos = (k == NMULT) ? iter_ge_pos[k] : iter_ge_pos[k] & ~iter_ge_pos[k+1];
      wire sel_neg;
      if (k == 1) begin : g_first
        assign sel_neg = iter_ge_neg[1] & ~iter_ge_zero;
      end else if (k == NMULT) begin : g_last
        assign sel_neg = ~iter_ge_neg[NMULT-1];
      end else begin : g_mid
        assign sel_neg = iter_ge_neg[k] & ~iter_ge_neg[k-1];
      end
      assign iter_mag[k] = sel_pos | sel_neg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Multiple select and complement
  // ---------------------------------------------------------------------------
  reg [MW-1:0] iter_pick;
  integer m;

  always @(*) begin
    iter_pick = {MW{1'b0}};
    for (m = 1; m <= NMULT; m = m + 1) begin
      iter_pick = iter_pick | (iter_mult[(m-1)*MW+:MW] & {MW{iter_mag[m]}});
    end
  end

  // The multiple sits at digits 35 to 1. A positive digit subtracts it as
  // the nines' complement over digits 36 to 1, and the +1 enters as the
  // carry into digit 1, which the shift leaves free.
  wire [RW-1:0] iter_addend;

  genvar i;
  generate
    for (i = 0; i < RDIG; i = i + 1) begin : g_addend
      if (i == 0) begin : g_low
        assign iter_addend[3:0] = 4'd0;
      end else if (i == RDIG - 1) begin : g_top
        assign iter_addend[4*i+:4] = iter_pos ? 4'd9 : 4'd0;
      end else begin : g_mid
        wire [3:0] digit = iter_pick[4*(i-1)+:4];
        assign iter_addend[4*i+:4] = iter_pos ? 4'd9 - digit : digit;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Remainder update
  // ---------------------------------------------------------------------------
  // Digit and carry shift up one place and each digit adds on its own. The
  // carry out goes to the register and never ripples, so every digit sum is
  // at most 9 + 1 + 9.
  generate
    for (i = 0; i < RDIG; i = i + 1) begin : g_rem
      wire [3:0] shifted = (i == 0) ? 4'd0 : iter_rem_dig[4*(i-1)+:4];
      wire carry_in;
      if (i == 0) begin : g_c0
        assign carry_in = 1'b0;
      end else if (i == 1) begin : g_c1
        assign carry_in = iter_pos;
      end else begin : g_cn
        assign carry_in = iter_rem_car[i-1];
      end
      wire [4:0] total = {1'b0, shifted} + {1'b0, iter_addend[4*i+:4]} + {4'd0, carry_in};
      wire wrap = total >= 5'd10;
      wire [3:0] fixed = total[3:0] - 4'd10;
      assign iter_rem_dig_next[4*i+:4] = wrap ? fixed : total[3:0];
      if (i < RDIG - 1) begin : g_cout
        assign iter_rem_car_next[i+1] = wrap;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // On-the-fly conversion
  // ---------------------------------------------------------------------------
  // quo holds the digits so far and quom that value minus one unit, so a
  // negative digit borrows from quom instead of propagating.
  reg [3:0] iter_k;
  integer n;

  always @(*) begin
    iter_k = 4'd0;
    for (n = 1; n <= NMULT; n = n + 1) begin
      iter_k = iter_k | (iter_mag[n] ? n[3:0] : 4'd0);
    end
  end

  wire [3:0] iter_qd = iter_neg ? 4'd10 - iter_k : iter_k;
  wire [3:0] iter_qmd = iter_pos ? iter_k - 4'd1 : 4'd9 - iter_k;

  assign iter_quo_next  = {(iter_neg ? iter_quom[QW-5:0] : iter_quo[QW-5:0]), iter_qd};
  assign iter_quom_next = {(iter_pos ? iter_quo[QW-5:0] : iter_quom[QW-5:0]), iter_qmd};

endmodule
