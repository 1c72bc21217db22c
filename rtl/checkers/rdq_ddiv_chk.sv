// ============================================================================
// rdq_ddiv_chk.sv : assertions on the decimal divide and square root
// ============================================================================

module rdq_ddiv_chk (
    clk,
    rst_n,
    ddiv_start_e2,
    iss_format_e2,
    ddiv_busy,
    ddiv_sqrt,
    ddiv_d128,
    ddiv_count,
    ddiv_step,
    ddiv_setup,
    ddiv_tail,
    ddiv_fire,
    iss_div_cancel,
    ddiv_valid_e4,
    ddiv_bundle_e4,
    ddiv_rem_dig,
    ddiv_rem_car,
    ddiv_root,
    ddiv_root_m,
    ddiv_norm0,
    ddiv_odd,
    ddiv_first,
    ddiv_finite,
    ddiv_est,
    ddiv_digit_neg,
    ddiv_digit_mag,
    ddiv_rem_neg_tl,
    ddiv_rem_zero_tl,
    ddiv_rem_zero_t2,
    ddiv_ideal,
    ddiv_low_t2,
    ddiv_exp_t2,
    ddiv_pref_t2,
    ddiv_chk_e6
);

  `include "rdq_defs.vh"

  // Cycles from the E2 start to the registered result, k - 2
  localparam integer CHK_SPAN34 = RDQ_K_DDIV34 - 2;
  localparam integer CHK_SPAN16 = RDQ_K_DDIV16 - 2;
  localparam integer CHK_BUNDLE_W = RDQ_WIN_W + 1 + 1 + 2 * RDQ_EXP_W + 1 + 3 + 1 + RDQ_COEF_W +
      RDQ_FLAG_W;
  localparam integer CHK_RDIG = 37;
  localparam integer CHK_QDIG = 36;
  localparam integer CHK_ROOT34 = RDQ_DIG34;
  localparam integer CHK_ROOT16 = RDQ_DIG16;

  // Wide enough for the square of a 36-digit root
  localparam integer CHK_W = 256;

  input logic clk;
  input logic rst_n;
  input logic ddiv_start_e2;
  input logic [RDQ_FMT_W-1:0] iss_format_e2;
  input logic ddiv_busy;
  input logic ddiv_sqrt;
  input logic ddiv_d128;
  input logic [5:0] ddiv_count;
  input logic ddiv_step;
  input logic ddiv_setup;
  input logic ddiv_tail;
  input logic ddiv_fire;
  input logic iss_div_cancel;
  input logic ddiv_valid_e4;
  input logic [CHK_BUNDLE_W-1:0] ddiv_bundle_e4;
  input logic [4*CHK_RDIG-1:0] ddiv_rem_dig;
  input logic [CHK_RDIG-1:1] ddiv_rem_car;
  input logic [4*CHK_QDIG-1:0] ddiv_root;
  input logic [4*CHK_QDIG-1:0] ddiv_root_m;
  input logic [RDQ_COEF_W-1:0] ddiv_norm0;
  input logic ddiv_odd;
  input logic [3:0] ddiv_first;
  input logic ddiv_finite;
  input logic [14:0] ddiv_est;
  input logic ddiv_digit_neg;
  input logic [9:1] ddiv_digit_mag;
  input logic ddiv_rem_neg_tl;
  input logic ddiv_rem_zero_tl;
  input logic ddiv_rem_zero_t2;
  input logic [RDQ_EXP_W-1:0] ddiv_ideal;
  input logic [RDQ_EXP_W-1:0] ddiv_low_t2;
  input logic [RDQ_EXP_W-1:0] ddiv_exp_t2;
  input logic [RDQ_EXP_W-1:0] ddiv_pref_t2;
  input logic ddiv_chk_e6;

  // --------------------------------------------------------------------------
  // First reset
  // --------------------------------------------------------------------------
  // Two-state runs start every flop and input at a random value. Nothing is
  // judged before the first clock edge that samples rst_n low, and no $past
  // reaches back before it. The declared start value of the flag is kept by
  // the random start, because initialized variables are not randomized.
  logic chk_reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) chk_reset_seen <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Values
  // --------------------------------------------------------------------------
  // Every value below is an integer in units of 10^-35, the weight of
  // window digit 0.
  typedef logic signed [CHK_W-1:0] wide_t;

  function automatic wide_t pow10(input integer power);
    wide_t value;
    value = 1;
    for (int n = 0; n < power; n++) value = value * 10;
    return value;
  endfunction

  function automatic wide_t win_value(input logic [4*CHK_QDIG-1:0] digits);
    wide_t value;
    value = 0;
    for (int i = CHK_QDIG - 1; i >= 0; i--) value = value * 10 + wide_t'(digits[4*i+:4]);
    return value;
  endfunction

  // Remainder digit i and the carry into it weigh 10^(i+1) units. The
  // remainder is held modulo 1000.
  function automatic wide_t rem_value(input logic [4*CHK_RDIG-1:0] digits,
                                      input logic [CHK_RDIG-1:1] carries);
    wide_t value;
    wide_t modulus;
    value = 0;
    for (int i = CHK_RDIG - 1; i >= 0; i--) begin
      value = value * 10 + wide_t'(digits[4*i+:4]);
      if (i > 0) value = value + wide_t'(carries[i]);
    end
    value   = value * 10;
    modulus = pow10(CHK_RDIG + 1);
    value   = value % modulus;
    if (value >= modulus / 2) value = value - modulus;
    return value;
  endfunction

  wide_t chk_rem;
  wide_t chk_root;
  wide_t chk_unit;
  wide_t chk_est;
  wide_t chk_digit;
  wide_t chk_next_unit;
  wide_t chk_low_bound;
  wide_t chk_high_bound;

  always_comb begin
    chk_rem        = rem_value(ddiv_rem_dig, ddiv_rem_car);
    chk_root       = win_value(ddiv_root);
    chk_unit       = pow10(CHK_QDIG - int'(ddiv_count));
    chk_next_unit  = pow10(CHK_QDIG - 1 - int'(ddiv_count));
    chk_est        = wide_t'($signed(ddiv_est)) * pow10(CHK_QDIG - 2);
    chk_digit      = 0;
    for (int k = 1; k <= 9; k++) if (ddiv_digit_mag[k]) chk_digit = wide_t'(k);
    if (ddiv_digit_neg) chk_digit = -chk_digit;
    chk_low_bound  = (chk_digit - 1) * (2 * chk_root + (chk_digit - 1) * chk_next_unit);
    chk_high_bound = (chk_digit + 1) * (2 * chk_root + (chk_digit + 1) * chk_next_unit);
  end

  // The iteration that follows count c - 1 holds the remainder and root of
  // digit c - 1
  wire chk_root_live = ddiv_busy && ddiv_sqrt && ddiv_finite && (ddiv_count != 6'd0) &&
      (int'(ddiv_count) <= (ddiv_d128 ? CHK_ROOT34 : CHK_ROOT16) + 1);
  wire chk_root_step = ddiv_step && ddiv_sqrt && ddiv_finite;

  // --------------------------------------------------------------------------
  // Fixed latency
  // --------------------------------------------------------------------------
  a_result_due_d128 :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_start_e2 && (iss_format_e2 == RDQ_FMT_D128) ##1 (!iss_div_cancel) [* (CHK_SPAN34 - 1)]
      |=> ddiv_valid_e4);

  a_result_due_d64 :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_start_e2 && (iss_format_e2 == RDQ_FMT_D64) ##1 (!iss_div_cancel) [* (CHK_SPAN16 - 1)]
      |=> ddiv_valid_e4);

  a_result_started :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_valid_e4 |->
      ($past(chk_reset_seen && ddiv_start_e2 && (iss_format_e2 == RDQ_FMT_D128), CHK_SPAN34) ||
       $past(chk_reset_seen && ddiv_start_e2 && (iss_format_e2 == RDQ_FMT_D64), CHK_SPAN16)));

  // One divide or square root at a time
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_start_e2 |-> !ddiv_busy);

  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_valid_e4 |=> !ddiv_valid_e4);

  // The bundle is ORed with the binary one, so it is zero when idle
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ($past(rst_n) !== 1'b1) || ddiv_valid_e4 || (ddiv_bundle_e4 == '0));

  // --------------------------------------------------------------------------
  // Residue check
  // --------------------------------------------------------------------------
  // A report comes only in E6, two cycles after the hand-over
  a_chk_known :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !$isunknown(ddiv_chk_e6));

  a_chk_in_e6 :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_chk_e6 |-> $past(ddiv_valid_e4, 2));

  // Every residue relation is exact, so a fault-free run never fails one
`ifndef RDQ_FAULT_RUN
  a_chk_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !ddiv_chk_e6);
`endif

  // --------------------------------------------------------------------------
  // Square root recurrence
  // --------------------------------------------------------------------------
  // These and the result properties below judge datapath values, which a
  // fault injection run flips on purpose, so such runs leave them out.
`ifndef RDQ_FAULT_RUN
  // Remainder bound: -2S + u < W < 2S + u, with u one unit of the last digit
  a_root_rem_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_root_live |->
      (chk_rem - chk_unit < 2 * chk_root) && (chk_unit - chk_rem < 2 * chk_root));

  // The root so far stays in (0.9, 10)
  a_root_range :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_root_live |-> (chk_root > 9 * pow10(CHK_QDIG - 2)) && (chk_root < pow10(CHK_QDIG)));

  // The estimate of 10W in tenths is low by less than 0.1112
  a_root_est_error :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_root_step |->
      (chk_est <= 10 * chk_rem) && (10 * chk_rem - chk_est < 1112 * pow10(CHK_QDIG - 5)));

  // The digit picked lies inside its selection interval,
  // (s - 1)(2S + (s - 1)u) < 10W < (s + 1)(2S + (s + 1)u)
  a_root_select :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_root_step |-> (10 * chk_rem > chk_low_bound) && (10 * chk_rem < chk_high_bound));

  // --------------------------------------------------------------------------
  // Square root result
  // --------------------------------------------------------------------------
  // The root after the sign correction is the radicand's root truncated to
  // its last digit, at window digit 1, and the remainder is zero exactly
  // when that root is exact. The radicand is c x 10^-33, or ten times that
  // for an odd exponent, and the root's units sit at window digit 35 or 17.
  wide_t chk_final;
  wide_t chk_target;

  always_comb begin
    chk_final  = win_value(ddiv_rem_neg_tl ? ddiv_root_m : ddiv_root);
    chk_target = win_value({8'd0, ddiv_norm0}) * (ddiv_odd ? 10 : 1) *
        (ddiv_d128 ? pow10(37) : pow10(1));
  end

  a_root_truncated :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_tail && ddiv_sqrt && ddiv_finite |->
      (chk_final * chk_final <= chk_target) &&
      ((chk_final + 10) * (chk_final + 10) > chk_target));

  a_root_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_tail && ddiv_sqrt && ddiv_finite |->
      ddiv_rem_zero_tl == (chk_final * chk_final == chk_target));

  // Trailing zeros of an exact root go no further than the preferred
  // exponent or the lowest non-zero digit, and an inexact root keeps all
  // its digits
  a_root_pref :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_fire && ddiv_sqrt && ddiv_finite && ddiv_rem_zero_t2 |->
      ($signed(ddiv_pref_t2) <= $signed(ddiv_ideal)) &&
      ((ddiv_pref_t2 == ddiv_ideal) || (ddiv_pref_t2 == ddiv_low_t2)));

  a_root_inexact_pref :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_fire && ddiv_sqrt && ddiv_finite && !ddiv_rem_zero_t2 |->
      ddiv_pref_t2 == ddiv_exp_t2);
`endif

  // --------------------------------------------------------------------------
  // Cover points
  // --------------------------------------------------------------------------
  c_root_exact :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_fire && ddiv_sqrt && ddiv_finite && ddiv_rem_zero_t2);

  c_root_inexact :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_fire && ddiv_sqrt && ddiv_finite && !ddiv_rem_zero_t2);

  c_root_odd :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_setup && ddiv_sqrt && ddiv_finite && ddiv_odd);

  c_root_even :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ddiv_setup && ddiv_sqrt && ddiv_finite && !ddiv_odd);

  c_root_d64 :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) ddiv_fire && ddiv_sqrt && !ddiv_d128);

  c_root_d128 :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) ddiv_fire && ddiv_sqrt && ddiv_d128);

  c_root_negative_digit :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) chk_root_step && ddiv_digit_neg);

  c_root_cancel :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) ddiv_busy && ddiv_sqrt && iss_div_cancel);

  genvar first;
  generate
    for (first = 1; first <= 9; first++) begin : g_first
      c_root_first :
      cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          ddiv_setup && ddiv_sqrt && ddiv_finite && (ddiv_first == first));
    end
  endgenerate

endmodule
