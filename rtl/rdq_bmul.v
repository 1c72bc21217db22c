// ============================================================================
// rdq_bmul.v : binary multiplier, FMA and conversions
// ============================================================================
module rdq_bmul (
    clk,
    rst_n,
    iss_valid_e1,
    iss_opcode_e1,
    iss_format_e1,
    iss_opcode_e2,
    iss_format_e2,
    iss_rm_e2,
    iss_host_e2,
    unp0_sign_e2,
    unp0_class_e2,
    unp0_coef_e2,
    unp0_exp_e2,
    unp0_lzc_e2,
    unp0_nsig_e2,
    unp0_nexp_e2,
    unp1_sign_e2,
    unp1_class_e2,
    unp1_coef_e2,
    unp1_exp_e2,
    unp1_lzc_e2,
    unp1_nsig_e2,
    unp1_nexp_e2,
    unp2_sign_e2,
    unp2_class_e2,
    unp2_coef_e2,
    unp2_exp_e2,
    unp2_lzc_e2,
    unp2_nsig_e2,
    unp2_nexp_e2,
    iss_flush,
    bmul_valid_e4,
    bmul_sum_e4,
    bmul_carry_e4,
    bmul_cin_e4,
    bmul_sticky_e4,
    bmul_sign_e4,
    bmul_exp_e4,
    bmul_pref_e4,
    bmul_spec_e4,
    bmul_spec_class_e4,
    bmul_spec_sign_e4,
    bmul_spec_pay_e4,
    bmul_spec_flags_e4,
    bmul_chk_e6
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer BMUL_CLS_W = 3;
  localparam integer BMUL_ROWS = 9;
  localparam integer BMUL_STEP = 2 * BMUL_ROWS;
  localparam integer BMUL_ITERS = 7;
  localparam integer BMUL_CNT_W = 3;
  localparam integer BMUL_MPL_W = BMUL_STEP * BMUL_ITERS;
  localparam integer BMUL_ACC_W = 115;
  localparam integer BMUL_HIGH_W = 2 * RDQ_BSIG_W - BMUL_MPL_W;
  localparam integer BMUL_XHIGH_W = 102;
  localparam integer BMUL_LOW_KEEP = BMUL_MPL_W - BMUL_STEP;
  localparam integer BMUL_WIN_LOW = 2 * RDQ_BSIG_W - RDQ_WIN_W;
  localparam integer BMUL_WIDE_W = RDQ_EXP_W + 2;

  localparam integer BMUL_LAST_VALUE = BMUL_ITERS - 1;
  localparam [BMUL_CNT_W-1:0] BMUL_LAST = BMUL_LAST_VALUE[BMUL_CNT_W-1:0];

  // Accumulator start value: the 2^114 that completes the rows' constants
  localparam [BMUL_ACC_W-1:0] BMUL_ACC_INIT = {1'b1, {(BMUL_ACC_W - 1) {1'b0}}};

  // Window position 0 is product bit 82, so its exponent is
  // nexp0 + nexp1 - 2 bias - 224 + 82.
  localparam integer BMUL_EOFF_VALUE = 2 * RDQ_B128_BIAS + 2 * (RDQ_BSIG_W - 1) - BMUL_WIN_LOW;
  localparam signed [BMUL_WIDE_W-1:0] BMUL_EOFF = BMUL_EOFF_VALUE[BMUL_WIDE_W-1:0];

  // Subnormal round position l = LMIN - exp. From l = 144 on, the window
  // cannot hold the round position, so the product is reduced to a round
  // bit and sticky placed under a low position instead.
  localparam integer BMUL_LMIN_VALUE = 1 - RDQ_B128_BIAS - (RDQ_BSIG_W - 1);
  localparam integer BMUL_LTOP_VALUE = RDQ_WIN_W - 1;
  localparam integer BMUL_EDGE_EXP_VALUE = BMUL_LMIN_VALUE - BMUL_LTOP_VALUE - 1;
  localparam signed [BMUL_WIDE_W-1:0] BMUL_EDGE_EXP = BMUL_EDGE_EXP_VALUE[BMUL_WIDE_W-1:0];
  localparam integer BMUL_FOLD_POS = 64;
  localparam integer BMUL_FOLD_EXP_VALUE = BMUL_LMIN_VALUE - BMUL_FOLD_POS;
  localparam [RDQ_EXP_W-1:0] BMUL_FOLD_EXP = BMUL_FOLD_EXP_VALUE[RDQ_EXP_W-1:0];

  // Every product with a window exponent above 16241 overflows. Such a
  // product goes as 2^143 plus sticky at exponent 16241, because larger
  // exponents leave the rounder's range.
  localparam integer BMUL_HUGE_EXP_VALUE = RDQ_B128_EMAXB - RDQ_B128_BIAS - (RDQ_WIN_W - 2);
  localparam signed [BMUL_WIDE_W-1:0] BMUL_HUGE_EXP = BMUL_HUGE_EXP_VALUE[BMUL_WIDE_W-1:0];

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire iss_valid_e1;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e1;
  input wire [RDQ_FMT_W-1:0] iss_format_e1;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e2;
  input wire [RDQ_FMT_W-1:0] iss_format_e2;
  input wire [RDQ_RM_W-1:0] iss_rm_e2;
  input wire [RDQ_HOST_W-1:0] iss_host_e2;

  input wire unp0_sign_e2;
  input wire [BMUL_CLS_W-1:0] unp0_class_e2;
  input wire [RDQ_COEF_W-1:0] unp0_coef_e2;
  input wire [RDQ_EXP_W-1:0] unp0_exp_e2;
  // Only the binary and decimal fields that the operations need are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDQ_LZC_W-1:0] unp0_lzc_e2;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RDQ_BSIG_W-1:0] unp0_nsig_e2;
  input wire [RDQ_EXP_W-1:0] unp0_nexp_e2;

  input wire unp1_sign_e2;
  input wire [BMUL_CLS_W-1:0] unp1_class_e2;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDQ_COEF_W-1:0] unp1_coef_e2;
  input wire [RDQ_EXP_W-1:0] unp1_exp_e2;
  input wire [RDQ_LZC_W-1:0] unp1_lzc_e2;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RDQ_BSIG_W-1:0] unp1_nsig_e2;
  input wire [RDQ_EXP_W-1:0] unp1_nexp_e2;

  input wire unp2_sign_e2;
  input wire [BMUL_CLS_W-1:0] unp2_class_e2;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDQ_COEF_W-1:0] unp2_coef_e2;
  input wire [RDQ_EXP_W-1:0] unp2_exp_e2;
  input wire [RDQ_LZC_W-1:0] unp2_lzc_e2;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RDQ_BSIG_W-1:0] unp2_nsig_e2;
  input wire [RDQ_EXP_W-1:0] unp2_nexp_e2;

  input wire iss_flush;

  output reg bmul_valid_e4;
  output reg [RDQ_WIN_W-1:0] bmul_sum_e4;
  output reg [RDQ_WIN_W-1:0] bmul_carry_e4;
  output reg bmul_cin_e4;
  output reg bmul_sticky_e4;
  output reg bmul_sign_e4;
  output reg [RDQ_EXP_W-1:0] bmul_exp_e4;
  output reg [RDQ_EXP_W-1:0] bmul_pref_e4;
  output reg bmul_spec_e4;
  output reg [BMUL_CLS_W-1:0] bmul_spec_class_e4;
  output reg bmul_spec_sign_e4;
  output reg [RDQ_COEF_W-1:0] bmul_spec_pay_e4;
  output reg [RDQ_FLAG_W-1:0] bmul_spec_flags_e4;
  output wire [2:0] bmul_chk_e6;

  // ===========================================================================
  // E1: start decode
  // ===========================================================================
  // The start is decoded from the E1 control line and registered, so the E2
  // select of the array inputs comes straight from a flop. The flush is
  // applied at both ends, which keeps the register equal to the E2 decode.
  wire bmul_b128_e1 = iss_format_e1 == RDQ_FMT_B128;
  wire bmul_dec_e1 = (iss_format_e1 == RDQ_FMT_D64) | (iss_format_e1 == RDQ_FMT_D128);
  wire bmul_cvt_op_e1 = (iss_opcode_e1 == RDQ_OP_CVTSF) | (iss_opcode_e1 == RDQ_OP_CVTUF) |
      (iss_opcode_e1 == RDQ_OP_CVTFS) | (iss_opcode_e1 == RDQ_OP_CVTFU);
  wire bmul_live_e1 = iss_valid_e1 & ~iss_flush;
  wire bmul_mul_e1 = bmul_live_e1 & bmul_b128_e1 & (iss_opcode_e1 == RDQ_OP_MUL);
  wire bmul_fma_e1 = bmul_live_e1 & bmul_b128_e1 & (iss_opcode_e1 == RDQ_OP_FMA);
  wire bmul_cvt_e1 = bmul_live_e1 & bmul_dec_e1 & bmul_cvt_op_e1;

  // Conversions between the radixes: binary source to decimal, decimal
  // source to binary
  wire bmul_bin_e1 = (iss_format_e1 == RDQ_FMT_B64) | bmul_b128_e1;
  wire bmul_any_dec_e1 = bmul_dec_e1 | (iss_format_e1 == RDQ_FMT_D32);
  wire bmul_to_dec_e1 = (iss_opcode_e1 == RDQ_OP_CVTD32) | (iss_opcode_e1 == RDQ_OP_CVTD64) |
      (iss_opcode_e1 == RDQ_OP_CVTD128);
  wire bmul_to_bin_e1 = (iss_opcode_e1 == RDQ_OP_CVTB64) | (iss_opcode_e1 == RDQ_OP_CVTB128);
  wire bmul_xcv_e1 = bmul_live_e1 & ((bmul_to_dec_e1 & bmul_bin_e1) |
      (bmul_to_bin_e1 & bmul_any_dec_e1));

  reg bmul_take_e2;
  reg bmul_fma_take_e2;
  reg bmul_cvt_take_e2;
  reg bmul_xcv_take_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmul_take_e2     <= 1'b0;
      bmul_fma_take_e2 <= 1'b0;
      bmul_cvt_take_e2 <= 1'b0;
      bmul_xcv_take_e2 <= 1'b0;
    end else begin
      bmul_take_e2     <= bmul_mul_e1 | bmul_fma_e1 | bmul_cvt_e1;
      bmul_fma_take_e2 <= bmul_fma_e1;
      bmul_cvt_take_e2 <= bmul_cvt_e1;
      bmul_xcv_take_e2 <= bmul_xcv_e1;
    end
  end

  // ===========================================================================
  // E2: start, specials and exponent
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Start
  // ---------------------------------------------------------------------------
  // The datapath selects take the start without the flush of this cycle,
  // which only stops the control. This keeps the trap decision off the
  // array's input muxes.
  wire bmul_start_e2 = bmul_take_e2 & ~iss_flush;
  wire bmul_fma_e2 = bmul_fma_take_e2 & ~iss_flush;
  wire bmul_cvt_e2 = bmul_cvt_take_e2 & ~iss_flush;

  // ---------------------------------------------------------------------------
  // Special operands
  // ---------------------------------------------------------------------------
  wire bmul_snan0_e2 = unp0_class_e2 == RDQ_CL_SNAN;
  wire bmul_snan1_e2 = unp1_class_e2 == RDQ_CL_SNAN;
  wire bmul_nan0_e2 = bmul_snan0_e2 | (unp0_class_e2 == RDQ_CL_QNAN);
  wire bmul_nan1_e2 = bmul_snan1_e2 | (unp1_class_e2 == RDQ_CL_QNAN);
  wire bmul_inf0_e2 = unp0_class_e2 == RDQ_CL_INF;
  wire bmul_inf1_e2 = unp1_class_e2 == RDQ_CL_INF;
  wire bmul_zero0_e2 = unp0_class_e2 == RDQ_CL_ZERO;
  wire bmul_zero1_e2 = unp1_class_e2 == RDQ_CL_ZERO;

  wire bmul_any_nan_e2 = bmul_nan0_e2 | bmul_nan1_e2;
  wire bmul_inf_zero_e2 = (bmul_inf0_e2 & bmul_zero1_e2) | (bmul_inf1_e2 & bmul_zero0_e2);
  wire bmul_spec_e2 = bmul_any_nan_e2 | bmul_inf0_e2 | bmul_inf1_e2;
  wire bmul_invalid_e2 = bmul_snan0_e2 | bmul_snan1_e2 | bmul_inf_zero_e2;
  wire bmul_sign_e2 = unp0_sign_e2 ^ unp1_sign_e2;
  wire bmul_zero_e2 = bmul_zero0_e2 | bmul_zero1_e2;

  // Binary NaN results are the canonical quiet NaN, so positive
  wire [BMUL_CLS_W-1:0] bmul_spec_class_e2 = (bmul_any_nan_e2 | bmul_inf_zero_e2) ? RDQ_CL_QNAN :
      RDQ_CL_INF;
  wire bmul_spec_sign_e2 = ~(bmul_any_nan_e2 | bmul_inf_zero_e2) & bmul_sign_e2;
  wire [RDQ_FLAG_W-1:0] bmul_spec_flags_e2 = {bmul_invalid_e2, {(RDQ_FLAG_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Exponent and tiny products
  // ---------------------------------------------------------------------------
  wire signed [BMUL_WIDE_W-1:0] bmul_nexp0_e2 = {{2{unp0_nexp_e2[RDQ_EXP_W-1]}}, unp0_nexp_e2};
  wire signed [BMUL_WIDE_W-1:0] bmul_nexp1_e2 = {{2{unp1_nexp_e2[RDQ_EXP_W-1]}}, unp1_nexp_e2};
  wire signed [BMUL_WIDE_W-1:0] bmul_wexp_e2 = bmul_nexp0_e2 + bmul_nexp1_e2 - BMUL_EOFF;
  wire bmul_edge_e2 = ~bmul_zero_e2 & (bmul_wexp_e2 == BMUL_EDGE_EXP);
  wire bmul_fold_e2 = ~bmul_zero_e2 & (bmul_wexp_e2 <= BMUL_EDGE_EXP);
  wire bmul_huge_e2 = ~bmul_zero_e2 & (bmul_wexp_e2 > BMUL_HUGE_EXP);

  reg [RDQ_EXP_W-1:0] bmul_exp_sel_e2;

  always @(*) begin
    if (bmul_zero_e2) begin
      bmul_exp_sel_e2 = {RDQ_EXP_W{1'b0}};
    end else if (bmul_fold_e2) begin
      bmul_exp_sel_e2 = BMUL_FOLD_EXP;
    end else if (bmul_huge_e2) begin
      bmul_exp_sel_e2 = BMUL_HUGE_EXP[RDQ_EXP_W-1:0];
    end else begin
      bmul_exp_sel_e2 = bmul_wexp_e2[RDQ_EXP_W-1:0];
    end
  end

  // ===========================================================================
  // Iterations
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  reg bmul_busy;
  reg [BMUL_CNT_W-1:0] bmul_count;
  reg bmul_fma;
  reg bmul_cvt;

  // Copies of the busy flop, one for each select of the shared array, so
  // the select muxes stay off the busy flop's wide net. They carry
  // dont_touch because synthesis would otherwise join them to bmul_busy.
  (* dont_touch = "true" *) reg [2:0] bmul_busy_sel;

  wire bmul_last = bmul_busy & (bmul_count == BMUL_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmul_busy     <= 1'b0;
      bmul_busy_sel <= 3'b000;
      bmul_count    <= {BMUL_CNT_W{1'b0}};
      bmul_fma      <= 1'b0;
      bmul_cvt      <= 1'b0;
    end else begin
      if (bmul_start_e2) begin
        bmul_fma <= bmul_fma_e2;
        bmul_cvt <= bmul_cvt_e2;
      end
      if (iss_flush) begin
        bmul_busy     <= 1'b0;
        bmul_busy_sel <= 3'b000;
        bmul_count    <= {BMUL_CNT_W{1'b0}};
      end else if (bmul_start_e2) begin
        bmul_busy     <= 1'b1;
        bmul_busy_sel <= 3'b111;
        bmul_count    <= {{(BMUL_CNT_W - 1) {1'b0}}, 1'b1};
      end else if (bmul_last) begin
        bmul_busy     <= 1'b0;
        bmul_busy_sel <= 3'b000;
        bmul_count    <= {BMUL_CNT_W{1'b0}};
      end else if (bmul_busy) begin
        bmul_count <= bmul_count + {{(BMUL_CNT_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operand and state flops
  // ---------------------------------------------------------------------------
  reg [RDQ_BSIG_W-1:0] bmul_mcand;
  reg [BMUL_MPL_W-1:0] bmul_mplier;
  reg bmul_mprev;
  reg [BMUL_ACC_W-1:0] bmul_acc_sum;
  reg [BMUL_ACC_W-1:0] bmul_acc_carry;
  reg bmul_low_carry;
  reg [BMUL_LOW_KEEP-1:0] bmul_low;
  reg bmul_sign;
  reg [RDQ_EXP_W-1:0] bmul_exp;
  reg bmul_edge;
  reg bmul_fold;
  reg bmul_huge;
  reg bmul_spec;
  reg [BMUL_CLS_W-1:0] bmul_spec_class;
  reg bmul_spec_sign;
  reg [RDQ_FLAG_W-1:0] bmul_spec_flags;

  // Conversion feed of the array
  wire bmul_xcv_iter;
  wire bmul_xcv_clear;
  wire bmul_xcv_mcand_load;
  wire [RDQ_BSIG_W-1:0] bmul_xcv_mcand;
  wire [BMUL_STEP-1:0] bmul_xcv_chunk;
  wire bmul_xcv_chunk_prev;

  // Iteration 0 runs on an array of its own, fed straight from E2. The
  // shared array then takes only flops of this unit, which keeps the E2
  // operand path off the resolve adder of the last iteration.
  wire [BMUL_MPL_W-1:0] bmul_arr_mplier = bmul_take_e2 ?
      {{(BMUL_MPL_W - RDQ_BSIG_W) {1'b0}}, unp1_nsig_e2} : bmul_mplier;

  wire [BMUL_ACC_W-1:0] bmul_first_sum;
  wire [BMUL_ACC_W-1:0] bmul_first_carry;
  wire [BMUL_STEP-1:0] bmul_first_low;
  wire bmul_first_low_cout;

  wire [BMUL_ACC_W-1:0] bmul_next_sum;
  wire [BMUL_ACC_W-1:0] bmul_next_carry;
  wire [BMUL_STEP-1:0] bmul_arr_low;
  wire bmul_arr_low_cout;

  // ---------------------------------------------------------------------------
  // Booth recoding
  // ---------------------------------------------------------------------------
  // The first array recodes the E2 multiplier alone. The shared array
  // picks after its recoders, between the held multiplier while busy and
  // the serial multiplier's chunks of a conversion otherwise. Its result is
  // taken only while busy or in a conversion iteration, so the pick needs
  // no conversion enable, which keeps the wide xcv_iter net off the select.
  wire [BMUL_STEP:0] bmul_bits_e2 = {unp1_nsig_e2[BMUL_STEP-1:0], 1'b0};
  wire [BMUL_STEP:0] bmul_bits_run = {bmul_mplier[BMUL_STEP-1:0], bmul_mprev};
  wire [BMUL_STEP:0] bmul_bits_xcv = {bmul_xcv_chunk, bmul_xcv_chunk_prev};
  wire [BMUL_ROWS-1:0] bmul_first_one;
  wire [BMUL_ROWS-1:0] bmul_first_two;
  wire [BMUL_ROWS-1:0] bmul_first_neg;
  wire [BMUL_ROWS-1:0] bmul_sel_one;
  wire [BMUL_ROWS-1:0] bmul_sel_two;
  wire [BMUL_ROWS-1:0] bmul_sel_neg;

  genvar row;

  generate
    for (row = 0; row < BMUL_ROWS; row = row + 1) begin : g_booth
      wire [2:0] new_bits = bmul_bits_e2[2*row+:3];
      wire [2:0] run_bits = bmul_bits_run[2*row+:3];
      wire run_one = run_bits[0] ^ run_bits[1];
      wire run_two = (run_bits[2] & ~run_bits[1] & ~run_bits[0]) |
          (~run_bits[2] & run_bits[1] & run_bits[0]);
      wire run_neg = run_bits[2] & ~(run_bits[1] & run_bits[0]);
      wire [2:0] xcv_bits = bmul_bits_xcv[2*row+:3];
      wire xcv_one = xcv_bits[0] ^ xcv_bits[1];
      wire xcv_two = (xcv_bits[2] & ~xcv_bits[1] & ~xcv_bits[0]) |
          (~xcv_bits[2] & xcv_bits[1] & xcv_bits[0]);
      wire xcv_neg = xcv_bits[2] & ~(xcv_bits[1] & xcv_bits[0]);

      assign bmul_first_one[row] = new_bits[0] ^ new_bits[1];
      assign bmul_first_two[row] = (new_bits[2] & ~new_bits[1] & ~new_bits[0]) |
          (~new_bits[2] & new_bits[1] & new_bits[0]);
      assign bmul_first_neg[row] = new_bits[2] & ~(new_bits[1] & new_bits[0]);

      assign bmul_sel_one[row] = bmul_busy_sel[0] ? run_one : xcv_one;
      assign bmul_sel_two[row] = bmul_busy_sel[1] ? run_two : xcv_two;
      assign bmul_sel_neg[row] = bmul_busy_sel[2] ? run_neg : xcv_neg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Arrays
  // ---------------------------------------------------------------------------
  rdq_bmul_arr u_arr_first (
      .arr_mcand     (unp0_nsig_e2),
      .arr_sel_one   (bmul_first_one),
      .arr_sel_two   (bmul_first_two),
      .arr_sel_neg   (bmul_first_neg),
      .arr_acc_sum   (BMUL_ACC_INIT),
      .arr_acc_carry ({BMUL_ACC_W{1'b0}}),
      .arr_low_cin   (1'b0),
      .arr_next_sum  (bmul_first_sum),
      .arr_next_carry(bmul_first_carry),
      .arr_low       (bmul_first_low),
      .arr_low_cout  (bmul_first_low_cout)
  );

  rdq_bmul_arr u_arr (
      .arr_mcand     (bmul_mcand),
      .arr_sel_one   (bmul_sel_one),
      .arr_sel_two   (bmul_sel_two),
      .arr_sel_neg   (bmul_sel_neg),
      .arr_acc_sum   (bmul_acc_sum),
      .arr_acc_carry (bmul_acc_carry),
      .arr_low_cin   (bmul_low_carry),
      .arr_next_sum  (bmul_next_sum),
      .arr_next_carry(bmul_next_carry),
      .arr_low       (bmul_arr_low),
      .arr_low_cout  (bmul_arr_low_cout)
  );

  wire [BMUL_ACC_W-1:0] bmul_step_sum = bmul_take_e2 ? bmul_first_sum : bmul_next_sum;
  wire [BMUL_ACC_W-1:0] bmul_step_carry = bmul_take_e2 ? bmul_first_carry : bmul_next_carry;
  wire [BMUL_STEP-1:0] bmul_step_low = bmul_take_e2 ? bmul_first_low : bmul_arr_low;
  wire bmul_step_low_cout = bmul_take_e2 ? bmul_first_low_cout : bmul_arr_low_cout;

  always @(posedge clk) begin
    if (bmul_take_e2) begin
      bmul_mcand <= unp0_nsig_e2;
    end else if (bmul_xcv_mcand_load) begin
      bmul_mcand <= bmul_xcv_mcand;
    end
    if (bmul_take_e2) begin
      bmul_sign       <= bmul_sign_e2;
      bmul_exp        <= bmul_exp_sel_e2;
      bmul_edge       <= bmul_edge_e2;
      bmul_fold       <= bmul_fold_e2;
      bmul_huge       <= bmul_huge_e2;
      bmul_spec       <= bmul_spec_e2;
      bmul_spec_class <= bmul_spec_class_e2;
      bmul_spec_sign  <= bmul_spec_sign_e2;
      bmul_spec_flags <= bmul_spec_flags_e2;
    end
    if (bmul_take_e2 | bmul_busy) begin
      bmul_mplier <= {{BMUL_STEP{1'b0}}, bmul_arr_mplier[BMUL_MPL_W-1:BMUL_STEP]};
      bmul_mprev  <= bmul_arr_mplier[BMUL_STEP-1];
      bmul_low    <= {bmul_step_low, bmul_low[BMUL_LOW_KEEP-1:BMUL_STEP]};
    end
    if (bmul_take_e2 | bmul_busy | bmul_xcv_iter) begin
      bmul_acc_sum   <= bmul_step_sum;
      bmul_acc_carry <= bmul_step_carry;
      bmul_low_carry <= bmul_step_low_cout;
    end else if (bmul_xcv_clear) begin
      bmul_acc_sum   <= BMUL_ACC_INIT;
      bmul_acc_carry <= {BMUL_ACC_W{1'b0}};
      bmul_low_carry <= 1'b0;
    end
  end

  // ===========================================================================
  // Last iteration: resolve and window
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // High resolve
  // ---------------------------------------------------------------------------
  // The accumulator holds the high product plus 2^114, which the truncation
  // to the product width drops. This add sits behind the array in the last
  // cycle, because the hand-over needs a carry vector of zero for every
  // round position down to a subnormal one.
  // The same add resolves the 102 high bits of a conversion product.
  wire [BMUL_XHIGH_W-1:0] bmul_high_wide = bmul_next_sum[BMUL_XHIGH_W-1:0] +
      bmul_next_carry[BMUL_XHIGH_W-1:0] + {{(BMUL_XHIGH_W - 1) {1'b0}}, bmul_arr_low_cout};
  wire [BMUL_HIGH_W-1:0] bmul_high = bmul_high_wide[BMUL_HIGH_W-1:0];
  wire [2*RDQ_BSIG_W-1:0] bmul_product = {bmul_high, bmul_arr_low, bmul_low};

  // ---------------------------------------------------------------------------
  // Window select
  // ---------------------------------------------------------------------------
  // A folded product keeps only its top bit as the round bit, and only at
  // l = 144. Its sticky is always set, because both significands have bit
  // 112 set: the product lies in [2^224, 2^226) and is not a power of two,
  // so a bit below the top one is set. The constant keeps the resolve adder
  // off the sticky flop.
  wire [RDQ_WIN_W-1:0] bmul_win_norm = bmul_product[BMUL_WIN_LOW+:RDQ_WIN_W];
  wire bmul_sticky_norm = |bmul_product[BMUL_WIN_LOW-1:0];
  wire bmul_fold_round = bmul_edge & bmul_win_norm[RDQ_WIN_W-1];
  wire [RDQ_WIN_W-1:0] bmul_win_fold = {
    {(RDQ_WIN_W - BMUL_FOLD_POS) {1'b0}}, bmul_fold_round, {(BMUL_FOLD_POS - 1) {1'b0}}
  };

  reg [RDQ_WIN_W-1:0] bmul_win;
  reg bmul_win_sticky;

  always @(*) begin
    if (bmul_spec) begin
      bmul_win        = {RDQ_WIN_W{1'b0}};
      bmul_win_sticky = 1'b0;
    end else if (bmul_huge) begin
      bmul_win        = {1'b1, {(RDQ_WIN_W - 1) {1'b0}}};
      bmul_win_sticky = 1'b1;
    end else if (bmul_fold) begin
      bmul_win        = bmul_win_fold;
      bmul_win_sticky = 1'b1;
    end else begin
      bmul_win        = bmul_win_norm;
      bmul_win_sticky = bmul_sticky_norm;
    end
  end

  // ===========================================================================
  // FMA fold cycles
  // ===========================================================================
  wire bmul_mul_done = bmul_last & ~bmul_fma & ~bmul_cvt;
  wire bmul_fma_load = bmul_last & bmul_fma;
  wire bmul_fma_done;
  wire [RDQ_WIN_W-1:0] bmul_fma_win;
  wire bmul_fma_sticky;
  wire bmul_fma_sign;
  wire [RDQ_EXP_W-1:0] bmul_fma_exp;
  wire bmul_fma_spec;
  wire [BMUL_CLS_W-1:0] bmul_fma_spec_class;
  wire bmul_fma_spec_sign;
  wire [RDQ_FLAG_W-1:0] bmul_fma_spec_flags;
  wire bmul_fma_chk_e6;
  wire [3:0] bmul_prod_r;

  rdq_bmul_fma u_fma (
      .clk           (clk),
      .rst_n         (rst_n),
      .iss_flush     (iss_flush),
      .fma_start_e2  (bmul_fma_e2),
      .fma_rm_e2     (iss_rm_e2),
      .fma_sign0_e2  (unp0_sign_e2),
      .fma_sign1_e2  (unp1_sign_e2),
      .fma_sign2_e2  (unp2_sign_e2),
      .fma_class0_e2 (unp0_class_e2),
      .fma_class1_e2 (unp1_class_e2),
      .fma_class2_e2 (unp2_class_e2),
      .fma_nexp0_e2  (unp0_nexp_e2),
      .fma_nexp1_e2  (unp1_nexp_e2),
      .fma_nexp2_e2  (unp2_nexp_e2),
      .fma_nsig2_e2  (unp2_nsig_e2),
      .fma_load      (bmul_fma_load),
      .fma_product   (bmul_product),
      .fma_done      (bmul_fma_done),
      .fma_win       (bmul_fma_win),
      .fma_sticky    (bmul_fma_sticky),
      .fma_sign      (bmul_fma_sign),
      .fma_exp       (bmul_fma_exp),
      .fma_spec      (bmul_fma_spec),
      .fma_spec_class(bmul_fma_spec_class),
      .fma_spec_sign (bmul_fma_spec_sign),
      .fma_spec_flags(bmul_fma_spec_flags),
      .fma_prod_r    (bmul_prod_r),
      .fma_chk_e6    (bmul_fma_chk_e6)
  );

  // ===========================================================================
  // Decimal integer conversions
  // ===========================================================================
  wire bmul_cvt_done = bmul_last & bmul_cvt;
  wire [RDQ_WIN_W-1:0] bmul_cvt_win;
  wire bmul_cvt_sticky;
  wire bmul_cvt_sign;
  wire [RDQ_EXP_W-1:0] bmul_cvt_exp;
  wire bmul_cvt_spec;
  wire [BMUL_CLS_W-1:0] bmul_cvt_spec_class;
  wire bmul_cvt_spec_sign;
  wire [RDQ_FLAG_W-1:0] bmul_cvt_spec_flags;
  wire bmul_cvt_chk_e6;

  rdq_bmul_cvt u_cvt (
      .clk           (clk),
      .cvt_start_e2  (bmul_cvt_e2),
      .cvt_opcode_e2 (iss_opcode_e2),
      .cvt_format_e2 (iss_format_e2),
      .cvt_host_e2   (iss_host_e2),
      .cvt_sign_e2   (unp0_sign_e2),
      .cvt_class_e2  (unp0_class_e2),
      .cvt_coef_e2   (unp0_coef_e2),
      .cvt_exp_e2    (unp0_exp_e2),
      .cvt_step      (bmul_busy & ~bmul_last),
      .cvt_win       (bmul_cvt_win),
      .cvt_sticky    (bmul_cvt_sticky),
      .cvt_sign      (bmul_cvt_sign),
      .cvt_exp       (bmul_cvt_exp),
      .cvt_spec      (bmul_cvt_spec),
      .cvt_spec_class(bmul_cvt_spec_class),
      .cvt_spec_sign (bmul_cvt_spec_sign),
      .cvt_spec_flags(bmul_cvt_spec_flags),
      .rst_n         (rst_n),
      .iss_flush     (iss_flush),
      .cvt_done      (bmul_cvt_done),
      .cvt_chk_e6    (bmul_cvt_chk_e6)
  );

  // ===========================================================================
  // Conversions between the radixes
  // ===========================================================================
  wire bmul_xcv_done;
  wire [RDQ_WIN_W-1:0] bmul_xcv_win;
  wire bmul_xcv_sticky;
  wire bmul_xcv_cin;
  wire bmul_xcv_sign;
  wire [RDQ_EXP_W-1:0] bmul_xcv_exp;
  wire bmul_xcv_spec;
  wire [BMUL_CLS_W-1:0] bmul_xcv_spec_class;
  wire bmul_xcv_spec_sign;
  wire [RDQ_FLAG_W-1:0] bmul_xcv_spec_flags;
  wire [1:0] bmul_xcv_chk_e6;

  rdq_bmul_xcv u_xcv (
      .clk           (clk),
      .rst_n         (rst_n),
      .iss_flush     (iss_flush),
      .xcv_take_e2   (bmul_xcv_take_e2),
      .xcv_opcode_e2 (iss_opcode_e2),
      .xcv_format_e2 (iss_format_e2),
      .xcv_sign_e2   (unp0_sign_e2),
      .xcv_class_e2  (unp0_class_e2),
      .xcv_coef_e2   (unp0_coef_e2),
      .xcv_exp_e2    (unp0_exp_e2),
      .xcv_nsig_e2   (unp0_nsig_e2),
      .xcv_nexp_e2   (unp0_nexp_e2),
      .xcv_arr_low   (bmul_arr_low),
      .xcv_arr_high  (bmul_high_wide),
      .xcv_iter      (bmul_xcv_iter),
      .xcv_clear     (bmul_xcv_clear),
      .xcv_mcand_load(bmul_xcv_mcand_load),
      .xcv_mcand     (bmul_xcv_mcand),
      .xcv_chunk     (bmul_xcv_chunk),
      .xcv_chunk_prev(bmul_xcv_chunk_prev),
      .xcv_done      (bmul_xcv_done),
      .xcv_win       (bmul_xcv_win),
      .xcv_sticky    (bmul_xcv_sticky),
      .xcv_cin       (bmul_xcv_cin),
      .xcv_sign      (bmul_xcv_sign),
      .xcv_exp       (bmul_xcv_exp),
      .xcv_spec      (bmul_xcv_spec),
      .xcv_spec_class(bmul_xcv_spec_class),
      .xcv_spec_sign (bmul_xcv_spec_sign),
      .xcv_spec_flags(bmul_xcv_spec_flags),
      .xcv_mcand_held(bmul_mcand),
      .xcv_chk_e6    (bmul_xcv_chk_e6)
  );

  // ===========================================================================
  // Residue checks
  // ===========================================================================
  wire bmul_chk_bmul_e6;

  rdq_bmul_res u_res (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_flush    (iss_flush),
      .res_take_e2  (bmul_take_e2),
      .res_mcand_e2 (unp0_nsig_e2),
      .res_mplier_e2(unp1_nsig_e2),
      .res_busy     (bmul_busy),
      .res_count    (bmul_count),
      .res_last     (bmul_last),
      .res_fma      (bmul_fma),
      .res_cvt      (bmul_cvt),
      .res_mcand    (bmul_mcand),
      .res_mplier   (bmul_mplier[BMUL_STEP-1:0]),
      .res_mprev    (bmul_mprev),
      .res_acc_sum  (bmul_acc_sum),
      .res_acc_carry(bmul_acc_carry),
      .res_low_carry(bmul_low_carry),
      .res_low      (bmul_low),
      .res_prod_r   (bmul_prod_r),
      .res_fail_e6  (bmul_chk_bmul_e6)
  );

  assign bmul_chk_e6 = {
    bmul_cvt_chk_e6 | bmul_xcv_chk_e6[1], bmul_fma_chk_e6, bmul_chk_bmul_e6 | bmul_xcv_chk_e6[0]
  };

  // ===========================================================================
  // Hand-over to E4
  // ===========================================================================
  // Operations started 7 cycles apart never finish in one cycle, and a
  // conversion holds the multiplier until its own hand-over, so the four
  // sources share the hand-over flops without arbitration.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bmul_valid_e4 <= 1'b0;
    end else begin
      bmul_valid_e4 <= (bmul_mul_done | bmul_cvt_done | bmul_fma_done | bmul_xcv_done) & ~iss_flush;
    end
  end

  always @(posedge clk) begin
    if (bmul_mul_done) begin
      bmul_sum_e4        <= bmul_win;
      bmul_carry_e4      <= {RDQ_WIN_W{1'b0}};
      bmul_cin_e4        <= 1'b0;
      bmul_sticky_e4     <= bmul_win_sticky;
      bmul_sign_e4       <= bmul_sign;
      bmul_exp_e4        <= bmul_exp;
      bmul_pref_e4       <= {RDQ_EXP_W{1'b0}};
      bmul_spec_e4       <= bmul_spec;
      bmul_spec_class_e4 <= bmul_spec_class;
      bmul_spec_sign_e4  <= bmul_spec_sign;
      bmul_spec_pay_e4   <= {RDQ_COEF_W{1'b0}};
      bmul_spec_flags_e4 <= bmul_spec_flags;
    end else if (bmul_cvt_done) begin
      bmul_sum_e4        <= bmul_cvt_win;
      bmul_carry_e4      <= {RDQ_WIN_W{1'b0}};
      bmul_cin_e4        <= 1'b0;
      bmul_sticky_e4     <= bmul_cvt_sticky;
      bmul_sign_e4       <= bmul_cvt_sign;
      bmul_exp_e4        <= bmul_cvt_exp;
      bmul_pref_e4       <= {RDQ_EXP_W{1'b0}};
      bmul_spec_e4       <= bmul_cvt_spec;
      bmul_spec_class_e4 <= bmul_cvt_spec_class;
      bmul_spec_sign_e4  <= bmul_cvt_spec_sign;
      bmul_spec_pay_e4   <= {RDQ_COEF_W{1'b0}};
      bmul_spec_flags_e4 <= bmul_cvt_spec_flags;
    end else if (bmul_fma_done) begin
      bmul_sum_e4        <= bmul_fma_win;
      bmul_carry_e4      <= {RDQ_WIN_W{1'b0}};
      bmul_cin_e4        <= 1'b0;
      bmul_sticky_e4     <= bmul_fma_sticky;
      bmul_sign_e4       <= bmul_fma_sign;
      bmul_exp_e4        <= bmul_fma_exp;
      bmul_pref_e4       <= {RDQ_EXP_W{1'b0}};
      bmul_spec_e4       <= bmul_fma_spec;
      bmul_spec_class_e4 <= bmul_fma_spec_class;
      bmul_spec_sign_e4  <= bmul_fma_spec_sign;
      bmul_spec_pay_e4   <= {RDQ_COEF_W{1'b0}};
      bmul_spec_flags_e4 <= bmul_fma_spec_flags;
    end else if (bmul_xcv_done) begin
      bmul_sum_e4        <= bmul_xcv_win;
      bmul_carry_e4      <= {RDQ_WIN_W{1'b0}};
      bmul_cin_e4        <= bmul_xcv_cin;
      bmul_sticky_e4     <= bmul_xcv_sticky;
      bmul_sign_e4       <= bmul_xcv_sign;
      bmul_exp_e4        <= bmul_xcv_exp;
      bmul_pref_e4       <= {RDQ_EXP_W{1'b0}};
      bmul_spec_e4       <= bmul_xcv_spec;
      bmul_spec_class_e4 <= bmul_xcv_spec_class;
      bmul_spec_sign_e4  <= bmul_xcv_spec_sign;
      bmul_spec_pay_e4   <= {RDQ_COEF_W{1'b0}};
      bmul_spec_flags_e4 <= bmul_xcv_spec_flags;
    end
  end

endmodule
