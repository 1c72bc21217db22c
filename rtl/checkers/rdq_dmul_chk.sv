// ============================================================================
// rdq_dmul_chk.sv : timing, placement and fold checks of the decimal multiplier
// ============================================================================

module rdq_dmul_chk (
    clk,
    rst_n,
    iss_flush,
    mul_start_e2,
    fma_start_e2,
    d128_e2,
    norm,
    fold_load,
    fold,
    fma,
    valid_e4,
    spec_e4,
    sum_e4,
    sticky_e4,
    exp_e4,
    pref_e4,
    fma_d128,
    fma_spec,
    fma_clamp,
    fma_sub,
    prod_zero,
    addend_zero,
    addend_pos,
    addend_lost,
    x_field,
    y_field,
    y_star,
    base,
    fold_shift,
    fold_zero,
    chk_e6
);

  `include "rdq_defs.vh"

  localparam integer CHK_CNT_W = 6;
  localparam integer CHK_WIDE_W = 18;
  localparam integer CHK_K_W = 6;
  localparam integer CHK_SH_W = 7;
  localparam integer CHK_FLD_W = 4 * (3 * RDQ_DIG34 + 2);
  localparam integer CHK_FOLD_STEPS = 3;

  // Cycles from the E2 start to the E4 hand-over
  localparam integer CHK_MUL128 = RDQ_K_DMUL34 - 2;
  localparam integer CHK_MUL64 = RDQ_K_DMUL16 - 2;
  localparam integer CHK_FMA128 = RDQ_K_DFMA34 - 2;
  localparam integer CHK_FMA64 = RDQ_K_DFMA16 - 2;

  // Field digit of the 2P-digit product top
  localparam integer CHK_PTOP128 = 2 * RDQ_DIG34;
  localparam integer CHK_PTOP64 = 2 * RDQ_DIG16 + RDQ_DIG34 - RDQ_DIG16;

  localparam integer CHK_LTOP = RDQ_WIN_DIG - 1;
  localparam integer CHK_EMIN128 = RDQ_DIG34 - 1 - RDQ_D128_BIAS;
  localparam integer CHK_EMIN64 = RDQ_DIG16 - 1 - RDQ_D64_BIAS;
  localparam signed [CHK_WIDE_W-1:0] CHK_LTOP_W = CHK_LTOP[CHK_WIDE_W-1:0];

  localparam [CHK_CNT_W-1:0] CHK_MUL128_W = CHK_MUL128[CHK_CNT_W-1:0];
  localparam [CHK_CNT_W-1:0] CHK_MUL64_W = CHK_MUL64[CHK_CNT_W-1:0];
  localparam [CHK_CNT_W-1:0] CHK_FMA128_W = CHK_FMA128[CHK_CNT_W-1:0];
  localparam [CHK_CNT_W-1:0] CHK_FMA64_W = CHK_FMA64[CHK_CNT_W-1:0];

  input logic clk;
  input logic rst_n;
  input logic iss_flush;
  input logic mul_start_e2;
  input logic fma_start_e2;
  input logic d128_e2;
  input logic norm;
  input logic fold_load;
  input logic [CHK_FOLD_STEPS-1:0] fold;
  input logic fma;
  input logic valid_e4;
  input logic spec_e4;
  input logic [RDQ_WIN_W-1:0] sum_e4;
  input logic sticky_e4;
  input logic [RDQ_EXP_W-1:0] exp_e4;
  input logic [RDQ_EXP_W-1:0] pref_e4;
  input logic fma_d128;
  input logic fma_spec;
  input logic fma_clamp;
  input logic fma_sub;
  input logic prod_zero;
  input logic addend_zero;
  input logic signed [CHK_WIDE_W-1:0] addend_pos;
  input logic [CHK_K_W-1:0] addend_lost;
  input logic [CHK_FLD_W-1:0] x_field;
  input logic [CHK_FLD_W-1:0] y_field;
  input logic [CHK_FLD_W-1:0] y_star;
  input logic [RDQ_EXP_W-1:0] base;
  input logic [CHK_SH_W-1:0] fold_shift;
  input logic fold_zero;
  input logic [1:0] chk_e6;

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
  // Hand-over timing
  // --------------------------------------------------------------------------
  // Every start reaches E4 at its class offset unless a flush cancels it
  a_mul128_timed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      mul_start_e2 && d128_e2 ##1 !iss_flush [* (CHK_MUL128 - 1)] |=> valid_e4);

  a_mul64_timed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      mul_start_e2 && !d128_e2 ##1 !iss_flush [* (CHK_MUL64 - 1)] |=> valid_e4);

  a_fma128_timed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      fma_start_e2 && d128_e2 ##1 !iss_flush [* (CHK_FMA128 - 1)] |=> valid_e4);

  a_fma64_timed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      fma_start_e2 && !d128_e2 ##1 !iss_flush [* (CHK_FMA64 - 1)] |=> valid_e4);

  a_one_start :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(mul_start_e2 && fma_start_e2));

  // Cycles since the last start, for the converse and the busy rule
  logic chk_armed;
  logic [CHK_CNT_W-1:0] chk_count;
  logic [CHK_CNT_W-1:0] chk_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_armed <= 1'b0;
      chk_count <= '0;
      chk_due   <= '0;
    end else if (mul_start_e2 || fma_start_e2) begin
      chk_armed <= 1'b1;
      chk_count <= 1;
      chk_due   <= fma_start_e2 ? (d128_e2 ? CHK_FMA128_W : CHK_FMA64_W) :
          (d128_e2 ? CHK_MUL128_W : CHK_MUL64_W);
    end else if (chk_armed) begin
      chk_armed <= !iss_flush && !valid_e4;
      chk_count <= chk_count + 1'b1;
    end
  end

  a_valid_timed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      valid_e4 |-> chk_armed && chk_count == chk_due);

  // The unit holds one operation from its start until its result is in E4
  a_start_when_free :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      mul_start_e2 || fma_start_e2 |-> !chk_armed || valid_e4);

  // --------------------------------------------------------------------------
  // FMA sequence
  // --------------------------------------------------------------------------
  a_norm_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      fma_start_e2 ##1 !iss_flush |-> norm);

  a_fold_only_fma :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      fold_load || (|fold) |-> fma);

  a_fold_steps :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      $onehot0({fold_load, fold}));

  // --------------------------------------------------------------------------
  // Result fields
  // --------------------------------------------------------------------------
  logic signed [7:0] chk_lead;

  always_comb begin
    chk_lead = -1;
    for (int digit = 0; digit < RDQ_WIN_DIG; digit++) begin
      if (sum_e4[4*digit+:4] != 4'd0) chk_lead = 8'(digit);
    end
  end

  wire signed [7:0] chk_place = fma_d128 ? 8'(RDQ_DIG34 + 1) : 8'(RDQ_DIG16 + 1);
  wire signed [CHK_WIDE_W-1:0] chk_exp = CHK_WIDE_W'(signed'(exp_e4));
  wire signed [CHK_WIDE_W-1:0] chk_pref = CHK_WIDE_W'(signed'(pref_e4));
  wire signed [CHK_WIDE_W-1:0] chk_qmin = fma_d128 ? -CHK_WIDE_W'(RDQ_D128_BIAS) :
      -CHK_WIDE_W'(RDQ_D64_BIAS);
  wire signed [CHK_WIDE_W-1:0] chk_lead_w = CHK_WIDE_W'(chk_lead);
  wire signed [CHK_WIDE_W-1:0] chk_emin = fma_d128 ? CHK_WIDE_W'(CHK_EMIN128) :
      CHK_WIDE_W'(CHK_EMIN64);
  wire chk_floor = chk_exp == chk_qmin - CHK_LTOP_W;
  wire chk_fma_out = valid_e4 && fma && !spec_e4;
  wire chk_live = chk_fma_out && chk_lead >= 0;

  // --------------------------------------------------------------------------
  // Placement
  // --------------------------------------------------------------------------
  // The placement and window assertions read datapath values, which the
  // fault-injection runs corrupt on purpose, so those runs leave them out.
`ifndef RDQ_FAULT_RUN
  // The placement steps have settled by the fold and hold through it
  a_placement_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      fold_load || (|fold) |-> $stable(y_star) && $stable(base) && $stable(fma_clamp));

  // A clamped product is its sticky digit alone
  a_clamped_product :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      fold_load && !fma_spec && fma_clamp |-> x_field[CHK_FLD_W-1:4] == '0);

  // A zero product leaves no digit or sticky digit in the product field,
  // and a zero addend none in the addend field
  a_zero_product_field :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      fold_load && !fma_spec && prod_zero |-> x_field == '0);

  a_zero_addend_field :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      fold_load && !fma_spec && addend_zero |-> y_field == '0);

  // The sticky digit is 0 or 1, and only one operand can fill it
  a_sticky_digit :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      fold_load && !fma_spec |-> x_field[3:1] == '0 && y_field[3:1] == '0 &&
                                 !(x_field[0] && y_field[0]));

  // --------------------------------------------------------------------------
  // Window
  // --------------------------------------------------------------------------
  // The leading digit sits at P + 1 unless the sum is short, when the
  // window holds all of it, or the window exponent stands at its floor
  a_lead_place :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_live |-> chk_lead <= chk_place &&
                   (chk_lead == chk_place || chk_floor || (fold_shift == '0 && !sticky_e4)));

  // Every digit of a finite decimal64 result lies in the bits of the format
  a_digits_in_format :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_fma_out && !fma_d128 |-> sum_e4[RDQ_WIN_W-1:4*(RDQ_DIG16+2)] == '0);

  // The round position max(2, pref - exp, qmin - exp) stays inside the
  // window
  a_round_inside :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_live |-> chk_qmin - chk_exp <= CHK_LTOP_W && chk_pref - chk_exp <= CHK_LTOP_W);

  a_zero_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_fma_out && chk_lead < 0 |-> !sticky_e4 || !fold_zero);
`endif

  // --------------------------------------------------------------------------
  // Fold cases
  // --------------------------------------------------------------------------
  wire signed [CHK_WIDE_W-1:0] chk_ptop = fma_d128 ? CHK_WIDE_W'(CHK_PTOP128) :
      CHK_WIDE_W'(CHK_PTOP64);
  wire chk_both = fold_load && !fma_spec && !prod_zero && !addend_zero;
  wire chk_both_out = chk_fma_out && !prod_zero && !addend_zero;
  wire chk_subnormal = chk_live && chk_exp + chk_lead_w < chk_emin;

  c_addend_above :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_both && !fma_clamp && addend_pos > chk_ptop);

  c_addend_overlap :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_both && !fma_clamp && addend_pos <= chk_ptop && addend_lost == '0);

  c_addend_below :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_both && !fma_clamp && addend_lost != '0);

  c_addend_clamped :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_both && fma_clamp);

  c_zero_product :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      fold_load && !fma_spec && prod_zero && !addend_zero);

  c_zero_addend :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      fold_load && !fma_spec && !prod_zero && addend_zero);

  c_effective_sub :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_both && fma_sub);

  c_cancel_zero :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_both_out && chk_lead < 0);

  c_cancel_subnormal :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_both_out && fma_sub && chk_subnormal);

  // --------------------------------------------------------------------------
  // Residue checks
  // --------------------------------------------------------------------------
  // Every check is exact, so a run without injected faults never raises one
`ifndef RDQ_FAULT_RUN
  a_no_residue_alarm :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) chk_e6 == 2'b00);
`endif

endmodule
