// ============================================================================
// rdq_bmul_chk.sv : operand, hand-over and conversion checks of the multiplier
// ============================================================================

module rdq_bmul_chk (
    clk,
    rst_n,
    iss_flush,
    start_e2,
    op0_class_e2,
    op0_sig_e2,
    op1_class_e2,
    op1_sig_e2,
    take_e2,
    busy,
    done,
    xcv_start_e2,
    xcv_dec_e2,
    xcv_run,
    xcv_iter,
    xcv_last,
    xcv_align,
    xcv_sh,
    xcv_dec,
    xcv_done,
    xcv_live,
    xcv_d32,
    xcv_d64,
    xcv_chunk,
    xcv_high,
    xcv_fine,
    xcv_field,
    xcv_int_top,
    xcv_bcd,
    xcv_exp,
    xcv_b64,
    valid_e4,
    sum_e4,
    carry_e4,
    cin_e4,
    exp_e4,
    spec_e4,
    chk_e6
);

  `include "rdq_defs.vh"

  localparam integer CHK_CLS_W = 3;
  localparam integer CHK_SOURCES = 4;
  localparam integer CHK_CHUNK_W = 13;
  localparam integer CHK_WIDE_W = 18;
  localparam integer CHK_INT_TOP_W = 5;
  localparam integer CHK_BD_DONE = RDQ_K_CVBD - 3;
  localparam integer CHK_DB_DONE = RDQ_K_CVDB - 3;
  localparam integer CHK_CNT_W = 6;
  localparam [CHK_CNT_W-1:0] CHK_BD_COUNT = CHK_BD_DONE[CHK_CNT_W-1:0];
  localparam [CHK_CNT_W-1:0] CHK_DB_COUNT = CHK_DB_DONE[CHK_CNT_W-1:0];

  // Decimal digits above the P + 2 of the integer of y
  localparam [RDQ_WIN_W-1:0] CHK_ABOVE32 = {RDQ_WIN_W{1'b1}} << (4 * (RDQ_DIG7 + 2));
  localparam [RDQ_WIN_W-1:0] CHK_ABOVE64 = {RDQ_WIN_W{1'b1}} << (4 * (RDQ_DIG16 + 2));

  // Window exponent at which a binary128 lead at bit 142, rounded at bit 30,
  // has the largest finite exponent
  localparam integer CHK_B128_LEAD = RDQ_WIN_W - 2;
  localparam integer CHK_B128_ROUND = CHK_B128_LEAD - RDQ_BSIG_W + 2;
  localparam integer CHK_B128_TOP_VALUE = RDQ_B128_EMAXB - RDQ_B128_BIAS - CHK_B128_LEAD;
  localparam signed [RDQ_EXP_W-1:0] CHK_B128_TOP = CHK_B128_TOP_VALUE[RDQ_EXP_W-1:0];

  input logic clk;
  input logic rst_n;
  input logic iss_flush;
  input logic start_e2;
  input logic [CHK_CLS_W-1:0] op0_class_e2;
  input logic [RDQ_BSIG_W-1:0] op0_sig_e2;
  input logic [CHK_CLS_W-1:0] op1_class_e2;
  input logic [RDQ_BSIG_W-1:0] op1_sig_e2;
  input logic take_e2;
  input logic busy;
  input logic [CHK_SOURCES-1:0] done;
  input logic xcv_start_e2;
  input logic xcv_dec_e2;
  input logic xcv_run;
  input logic xcv_iter;
  input logic xcv_last;
  input logic xcv_align;
  input logic xcv_sh;
  input logic xcv_dec;
  input logic xcv_done;
  input logic xcv_live;
  input logic xcv_d32;
  input logic xcv_d64;
  input logic [CHK_CHUNK_W-1:0] xcv_chunk;
  input logic [2:0] xcv_high;
  input logic signed [CHK_WIDE_W-1:0] xcv_fine;
  input logic signed [CHK_WIDE_W-1:0] xcv_field;
  input logic [CHK_INT_TOP_W-1:0] xcv_int_top;
  input logic [RDQ_WIN_W-1:0] xcv_bcd;
  input logic [RDQ_EXP_W-1:0] xcv_exp;
  input logic xcv_b64;
  input logic valid_e4;
  input logic [RDQ_WIN_W-1:0] sum_e4;
  input logic [RDQ_WIN_W-1:0] carry_e4;
  input logic cin_e4;
  input logic [RDQ_EXP_W-1:0] exp_e4;
  input logic spec_e4;
  input logic [2:0] chk_e6;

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
  // Product operands
  // --------------------------------------------------------------------------
  // The sticky bit of a folded tiny product is a constant 1, which is only
  // right when both significands have their top bit set.
  wire chk_live0_e2 = (op0_class_e2 == RDQ_CL_SUB) || (op0_class_e2 == RDQ_CL_NORM);
  wire chk_live1_e2 = (op1_class_e2 == RDQ_CL_SUB) || (op1_class_e2 == RDQ_CL_NORM);

`ifndef RDQ_FAULT_RUN
  a_op0_normalized :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      start_e2 && chk_live0_e2 |-> op0_sig_e2[RDQ_BSIG_W-1]);

  a_op1_normalized :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      start_e2 && chk_live1_e2 |-> op1_sig_e2[RDQ_BSIG_W-1]);
`endif

  // --------------------------------------------------------------------------
  // Hand-over
  // --------------------------------------------------------------------------
  // Multiply, integer conversion, FMA and radix conversion share the E4
  // flops without arbitration.
  a_one_handover :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      $onehot0(done));

  // --------------------------------------------------------------------------
  // Conversion protocol
  // --------------------------------------------------------------------------
  // A conversion holds the array from its E2 cycle to its hand-over, and
  // the operation before it has left the array by its E2 cycle.
  a_xcv_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_start_e2 || xcv_run |-> !take_e2 && !busy);

  a_xcv_not_running :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_start_e2 |-> !xcv_run);

  a_xcv_iter_in_run :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_iter |-> xcv_run);

  a_xcv_strobe_in_run :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_sh || xcv_align |-> xcv_run);

  a_xcv_done_cvbd :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_start_e2 && xcv_dec_e2 ##1 !iss_flush [* (CHK_BD_DONE - 1)] |=> xcv_done);

  a_xcv_done_cvdb :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_start_e2 && !xcv_dec_e2 ##1 !iss_flush [* (CHK_DB_DONE - 1)] |=> xcv_done);

  // Cycles since the last start, for the converse
  logic chk_armed;
  logic chk_to_dec;
  logic [CHK_CNT_W-1:0] chk_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_armed  <= 1'b0;
      chk_to_dec <= 1'b0;
      chk_count  <= '0;
    end else if (xcv_start_e2) begin
      chk_armed  <= 1'b1;
      chk_to_dec <= xcv_dec_e2;
      chk_count  <= 1;
    end else if (chk_armed) begin
      chk_armed <= !iss_flush && !xcv_done;
      chk_count <= chk_count + 1'b1;
    end
  end

  a_xcv_done_timed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_done |-> chk_armed && chk_count == (chk_to_dec ? CHK_BD_COUNT : CHK_DB_COUNT));

  // --------------------------------------------------------------------------
  // Conversion datapath
  // --------------------------------------------------------------------------
  // The serial product of the two normalized table entries leads at bit 401
  // or 402, and the product with the normalized operand one or two bits
  // above 513 plus that lead. The window and the run test rely on both.
  // xcv_chunk is bits 413 to 401 of the serial product in its last chunk,
  // xcv_high bits 515 to 513 of the product.
  wire chk_s_top = xcv_chunk[1];

`ifndef RDQ_FAULT_RUN
  a_xcv_table_lead :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_last && xcv_live |-> xcv_chunk[CHK_CHUNK_W-1:2] == 0 && xcv_chunk[1:0] != 0);

  a_xcv_product_lead :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_last && xcv_live |-> (chk_s_top ? xcv_high[2:1] != 0 :
                                !xcv_high[2] && xcv_high[1:0] != 0));

  // Binary to decimal: the integer of y starts 0 to 5 bits above its base,
  // the run field ends 135 to 229 bits above bit 262, and the integer fits
  // in 118 bits
  a_xcv_fine :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_sh && xcv_dec && xcv_live |-> xcv_fine >= 0 && xcv_fine <= 5);

  a_xcv_field :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_sh && xcv_dec && xcv_live |-> xcv_field >= 135 && xcv_field <= 229);

  a_xcv_int_fits :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_align && xcv_live |-> xcv_int_top == 0);
`endif

  // The integer has P + 1 or P + 2 digits after the run test
  wire [RDQ_WIN_W-1:0] chk_above = xcv_d32 ? CHK_ABOVE32 : xcv_d64 ? CHK_ABOVE64 :
      {RDQ_WIN_W{1'b0}};
  wire chk_digit_p = xcv_d32 ? xcv_bcd[4*RDQ_DIG7+:8] != 0 :
      xcv_d64 ? xcv_bcd[4*RDQ_DIG16+:8] != 0 : xcv_bcd[4*RDQ_DIG34+:8] != 0;

  // A zero, infinity or NaN goes over an empty window at exponent 0, as
  // the multiply's do, so E4 takes no round position from it
  a_xcv_special_exp :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_done && !xcv_live |-> xcv_exp == '0);

`ifndef RDQ_FAULT_RUN
  a_xcv_digits :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      xcv_done && xcv_dec && xcv_live |-> (xcv_bcd & chk_above) == 0 && chk_digit_p);
`endif

  // --------------------------------------------------------------------------
  // Binary128 conversion window at E4
  // --------------------------------------------------------------------------
  // The window leads at bit 142, or at 143 when the product leads at bit
  // 515. E6 forms the exponents base + 1 and base + 2 in 16 bits, and at
  // the top exponent with bit 143 set base + 1 already overflows and base +
  // 2 wraps. So no conversion hands over an exponent above the top, and at
  // the top a window reaching bit 143 never has bits 142 to 31 all ones,
  // which rounding could carry out of. The closest decimal128 value below
  // 2^16385 lies 2^-112.81 below it, more than one binary128 unit (2^-113).
  logic chk_b128_e4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_b128_e4 <= 1'b0;
    end else begin
      chk_b128_e4 <= xcv_done && xcv_live && !xcv_dec && !xcv_b64;
    end
  end

  wire [RDQ_WIN_W:0] chk_w_e4 = {1'b0, sum_e4} + {1'b0, carry_e4} + (RDQ_WIN_W + 1)'(cin_e4);
  wire chk_b128_live_e4 = valid_e4 && chk_b128_e4 && !spec_e4;
  wire chk_at_top_e4 = chk_b128_live_e4 && $signed(exp_e4) >= CHK_B128_TOP;

`ifndef RDQ_FAULT_RUN
  a_xcv_b128_exp :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_b128_live_e4 |-> $signed(exp_e4) <= CHK_B128_TOP);

  a_xcv_b128_top :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_at_top_e4 |-> !chk_w_e4[RDQ_WIN_W] &&
      !(chk_w_e4[RDQ_WIN_W-1] && &chk_w_e4[RDQ_WIN_W-2:CHK_B128_ROUND]));
`endif

  // --------------------------------------------------------------------------
  // Residue checks
  // --------------------------------------------------------------------------
  // Every check is exact, so a fault-free run never raises a bit. Fault
  // runs leave this out, because their injected flips must raise one.
`ifndef RDQ_FAULT_RUN
  a_no_check_alarm :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_e6 == '0);
`endif

endmodule

// Only binary multiplies and FMAs load the array from the normalized
// significands; decimal integer conversions take their own path.
bind rdq_bmul rdq_bmul_chk u_bmul_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .iss_flush   (iss_flush),
    .start_e2    (bmul_start_e2 && !bmul_cvt_e2),
    .op0_class_e2(unp0_class_e2),
    .op0_sig_e2  (unp0_nsig_e2),
    .op1_class_e2(unp1_class_e2),
    .op1_sig_e2  (unp1_nsig_e2),
    .take_e2     (bmul_take_e2),
    .busy        (bmul_busy),
    .done        ({bmul_mul_done, bmul_cvt_done, bmul_fma_done, bmul_xcv_done}),
    .xcv_start_e2(u_xcv.xcv_start_e2),
    .xcv_dec_e2  (u_xcv.xcv_dec_e2),
    .xcv_run     (u_xcv.xcv_run),
    .xcv_iter    (bmul_xcv_iter),
    .xcv_last    (u_xcv.xcv_last),
    .xcv_align   (u_xcv.xcv_align),
    .xcv_sh      (u_xcv.xcv_sh),
    .xcv_dec     (u_xcv.xcv_dec),
    .xcv_done    (bmul_xcv_done),
    .xcv_live    (u_xcv.xcv_finite),
    .xcv_d32     (u_xcv.xcv_d32),
    .xcv_d64     (u_xcv.xcv_d64),
    .xcv_chunk   (bmul_xcv_chunk[17:5]),
    .xcv_high    (bmul_high_wide[101:99]),
    .xcv_fine    (u_xcv.xcv_fine_full),
    .xcv_field   (u_xcv.xcv_top_full),
    .xcv_int_top (u_xcv.u_prod.prod_shifted[122:118]),
    .xcv_bcd     (u_xcv.u_dec.dec_bcd),
    .xcv_exp     (u_xcv.xcv_exp),
    .xcv_b64     (u_xcv.xcv_b64),
    .valid_e4    (bmul_valid_e4),
    .sum_e4      (bmul_sum_e4),
    .carry_e4    (bmul_carry_e4),
    .cin_e4      (bmul_cin_e4),
    .exp_e4      (bmul_exp_e4),
    .spec_e4     (bmul_spec_e4),
    .chk_e6      (bmul_chk_e6)
);
