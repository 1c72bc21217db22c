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
    iter_est_bcd,
    iter_digit_neg
);

  localparam integer RDIG = 37;
  localparam integer RW = 4 * RDIG;
  localparam integer MDIG = 35;
  localparam integer MW = 4 * MDIG;
  localparam integer NMULT = 9;
  localparam integer EST_DIG = 4;
  localparam integer EST_LOW = 32;
  localparam integer EST_W = 4 * EST_DIG;
  localparam integer THR_W = EST_W + 1;
  localparam integer BIN_W = 15;
  localparam [EST_W-1:0] EST_MINUS_TWO = 16'h9998;
  localparam integer QDIG = 36;
  localparam integer QW = 4 * QDIG;

  input wire [RW-5:0] iter_rem_dig;
  input wire [RDIG-2:1] iter_rem_car;
  input wire [NMULT*MW-1:0] iter_mult;
  input wire [NMULT*THR_W-1:0] iter_thr_pos;
  input wire [(NMULT-1)*EST_W-1:0] iter_thr_neg;
  input wire [QW-5:0] iter_quo;
  input wire [QW-5:0] iter_quom;
  output wire [RW-1:0] iter_rem_dig_next;
  output wire [RDIG-1:1] iter_rem_car_next;
  output wire [QW-1:0] iter_quo_next;
  output wire [QW-1:0] iter_quom_next;
  output wire [BIN_W-1:0] iter_estimate;
  output wire [EST_W-1:0] iter_est_bcd;
  output wire iter_digit_neg;

  // ---------------------------------------------------------------------------
  // Remainder estimate
  // ---------------------------------------------------------------------------
  // Digit i of the remainder has weight 10^(i-34). The estimate is ten times
  // the remainder in tenths, from digits and carries 35 to 32, modulo 10^4.
  // What it leaves out is below 0.12, and the true value lies in (-100, 100),
  // so an estimate of 5000 or more stands for a negative value.
  // The carries are resolved here and the estimate stays in BCD, so the
  // comparisons need no conversion to binary.
  // The window carries come from a lookahead over digit generate and
  // propagate, and each digit and the sign are formed for both carries in
  // and picked by them, because a ripple through the window is too deep in
  // front of the comparisons.
  wire [  EST_W-1:0] iter_est;
  wire [EST_DIG-2:0] iter_est_gen;
  wire [EST_DIG-2:1] iter_est_prop;
  wire [  EST_W-1:0] iter_est_flat;
  wire [  EST_W-1:0] iter_est_up;
  wire [EST_DIG-1:0] iter_est_car;

  genvar k;
  generate
    for (k = 0; k < EST_DIG; k = k + 1) begin : g_est
      wire [3:0] digit = iter_rem_dig[4*(EST_LOW+k)+:4];
      wire [4:0] total = {1'b0, digit} + {4'd0, iter_rem_car[EST_LOW+k]};
      wire [4:0] total_up = total + 5'd1;
      wire [3:0] fixed = total[3:0] - 4'd10;
      wire [3:0] fixed_up = total_up[3:0] - 4'd10;
      assign iter_est_flat[4*k+:4] = (total >= 5'd10) ? fixed : total[3:0];
      if (k < EST_DIG - 1) begin : g_gen
        assign iter_est_gen[k] = total >= 5'd10;
      end
      if (k > 0 && k < EST_DIG - 1) begin : g_prop
        assign iter_est_prop[k] = total == 5'd9;
      end
      assign iter_est_up[4*k+:4] = (total_up >= 5'd10) ? fixed_up : total_up[3:0];
    end
  endgenerate

  // Window carries
  assign iter_est_car[0] = 1'b0;
  assign iter_est_car[1] = iter_est_gen[0];
  assign iter_est_car[2] = iter_est_gen[1] | (iter_est_prop[1] & iter_est_gen[0]);
  assign iter_est_car[3] = iter_est_gen[2] | (iter_est_prop[2] & iter_est_gen[1]) |
      (iter_est_prop[2] & iter_est_prop[1] & iter_est_gen[0]);

  generate
    for (k = 0; k < EST_DIG; k = k + 1) begin : g_est_pick
      assign iter_est[4*k+:4] = iter_est_car[k] ? iter_est_up[4*k+:4] : iter_est_flat[4*k+:4];
    end
  endgenerate

  wire iter_est_neg_flat = iter_est_flat[EST_W-1-:4] >= 4'd5;
  wire iter_est_neg_up = iter_est_up[EST_W-1-:4] >= 4'd5;
  wire iter_est_neg = iter_est_car[EST_DIG-1] ? iter_est_neg_up : iter_est_neg_flat;

  assign iter_est_bcd = iter_est;

  // The same estimate as a signed binary number, for the bound checker
  wire [13:0] iter_est_sum = ({10'd0, iter_rem_dig[4*35+:4]} + {13'd0, iter_rem_car[35]}) *
      14'd1000 + ({10'd0, iter_rem_dig[4*34+:4]} + {13'd0, iter_rem_car[34]}) * 14'd100 +
      ({10'd0, iter_rem_dig[4*33+:4]} + {13'd0, iter_rem_car[33]}) * 14'd10 +
      {10'd0, iter_rem_dig[4*32+:4]} + {13'd0, iter_rem_car[32]};

  assign iter_estimate = (iter_est_sum >= 14'd5000) ? {1'b0, iter_est_sum} - 15'd10000 :
      {1'b0, iter_est_sum};

  // ---------------------------------------------------------------------------
  // Digit selection
  // ---------------------------------------------------------------------------
  // The digit set is -9 to 9. ge_pos[k] says q >= k and ge_neg[k] says
  // q >= -k, so the comparisons form a thermometer code. A threshold holds
  // its value modulo 10^4 in BCD below its sign. A non-negative estimate
  // meets every negative threshold, a negative one no positive threshold,
  // and within one sign the BCD codes compare as plain numbers.
  wire [NMULT:1] iter_ge_pos;
  wire [NMULT-1:1] iter_ge_neg;
  wire iter_ge_zero = ~iter_est_neg | (iter_est >= EST_MINUS_TWO);

  generate
    for (k = 1; k <= NMULT; k = k + 1) begin : g_cmp
      wire [THR_W-1:0] thr_pos = iter_thr_pos[(k-1)*THR_W+:THR_W];
      wire thr_pos_neg = thr_pos[THR_W-1];
      wire pos_reach = iter_est >= thr_pos[EST_W-1:0];
      assign iter_ge_pos[k] = iter_est_neg ? thr_pos_neg & pos_reach : thr_pos_neg | pos_reach;
      if (k < NMULT) begin : g_neg
        wire [EST_W-1:0] thr_neg = iter_thr_neg[(k-1)*EST_W+:EST_W];
        assign iter_ge_neg[k] = ~iter_est_neg | (iter_est >= thr_neg);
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
