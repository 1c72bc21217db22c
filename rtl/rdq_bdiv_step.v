// ============================================================================
// rdq_bdiv_step.v : one radix-4 SRT divide or square root iteration
// ============================================================================
module rdq_bdiv_step (
    step_sqrt,
    step_ws,
    step_wc,
    step_q,
    step_qm,
    step_mask,
    step_d,
    step_ws_next,
    step_wc_next,
    step_q_next,
    step_qm_next,
    step_digit_pos,
    step_digit_neg,
    step_digit_two
);
  // ---------------------------------------------------------------------------
  // Fixed-point layout
  // ---------------------------------------------------------------------------
  // Every vector holds 2 integer and 116 fraction bits in two's complement.
  // Only the estimate of 4w needs 2 more integer bits.
  localparam integer STEP_W = 118;
  localparam integer STEP_W4 = STEP_W + 2;
  localparam integer STEP_FRAC = 116;
  localparam integer STEP_EST_W = 8;
  localparam integer STEP_INDEX_W = 3;

  input wire step_sqrt;
  input wire [STEP_W-1:0] step_ws;
  input wire [STEP_W-1:0] step_wc;
  input wire [STEP_W-1:0] step_q;
  input wire [STEP_W-1:0] step_qm;
  input wire [STEP_W-1:0] step_mask;
  input wire [STEP_W-1:0] step_d;
  output wire [STEP_W-1:0] step_ws_next;
  output wire [STEP_W-1:0] step_wc_next;
  output wire [STEP_W-1:0] step_q_next;
  output wire [STEP_W-1:0] step_qm_next;
  output wire step_digit_pos;
  output wire step_digit_neg;
  output wire step_digit_two;

  // ---------------------------------------------------------------------------
  // Shifted remainder and its estimate
  // ---------------------------------------------------------------------------
  wire [STEP_W4-1:0] step_ws4 = {step_ws, 2'b00};
  wire [STEP_W4-1:0] step_wc4 = {step_wc, 2'b00};
  wire [STEP_EST_W-1:0] step_est = step_ws4[STEP_W4-1-:STEP_EST_W] +
      step_wc4[STEP_W4-1-:STEP_EST_W];

  // ---------------------------------------------------------------------------
  // Digit selection
  // ---------------------------------------------------------------------------
  // The square root indexes by 2S, which is 2 only for S = 1.
  wire [STEP_INDEX_W-1:0] step_root_index = step_q[STEP_FRAC] ? {STEP_INDEX_W{1'b1}} :
      step_q[STEP_FRAC-2-:STEP_INDEX_W];
  wire [STEP_INDEX_W-1:0] step_index = step_sqrt ? step_root_index :
      step_d[STEP_FRAC-1-:STEP_INDEX_W];
  wire step_pos;
  wire step_neg;
  wire step_two;

  rdq_bdiv_sel u_sel (
      .sel_est  (step_est),
      .sel_index(step_index),
      .sel_pos  (step_pos),
      .sel_neg  (step_neg),
      .sel_two  (step_two)
  );

  wire step_nonzero = step_pos | step_neg;

  assign step_digit_pos = step_pos;
  assign step_digit_neg = step_neg;
  assign step_digit_two = step_two;

  // ---------------------------------------------------------------------------
  // Multiple
  // ---------------------------------------------------------------------------
  // Divide subtracts s x d. Square root subtracts s x (2S + s u) with u the
  // digit weight, formed from S for s > 0 and from SM = S - 4u for s < 0 so
  // that the s u part only fills zero bits below the partial root.
  wire [STEP_W-1:0] step_base = ~step_sqrt ? step_d : (step_neg ? step_qm : step_q);
  wire [STEP_W-1:0] step_base1 = {step_base[STEP_W-2:0], 1'b0};
  wire [STEP_W-1:0] step_base2 = {step_base[STEP_W-3:0], 2'b00};
  wire [STEP_W-1:0] step_scaled = step_sqrt ? (step_two ? step_base2 : step_base1) :
      (step_two ? step_base1 : step_base);

  wire [STEP_W-1:0] step_mask1 = {step_mask[STEP_W-2:0], 1'b0};
  wire [STEP_W-1:0] step_mask2 = {step_mask[STEP_W-3:0], 2'b00};
  wire [STEP_W-1:0] step_mask3 = {step_mask[STEP_W-4:0], 3'b000};
  reg [STEP_W-1:0] step_tail;

  always @* begin
    case ({
      step_neg, step_two
    })
      2'b00:   step_tail = step_mask;
      2'b01:   step_tail = step_mask2;
      2'b10:   step_tail = step_mask | step_mask1 | step_mask2;
      default: step_tail = step_mask2 | step_mask3;
    endcase
  end

  wire [STEP_W-1:0] step_term = step_scaled | (step_sqrt ? step_tail : {STEP_W{1'b0}});
  wire [STEP_W-1:0] step_addend = ~step_nonzero ? {STEP_W{1'b0}} :
      (step_pos ? ~step_term : step_term);

  // ---------------------------------------------------------------------------
  // Carry-save remainder update
  // ---------------------------------------------------------------------------
  // The carry out of the top bit leaves the 2 integer bits and is dropped
  wire [STEP_W-2:0] step_low_s = step_ws4[STEP_W-2:0];
  wire [STEP_W-2:0] step_low_c = step_wc4[STEP_W-2:0];
  wire [STEP_W-2:0] step_low_a = step_addend[STEP_W-2:0];
  wire [STEP_W-2:0] step_major = (step_low_s & step_low_c) | (step_low_s & step_low_a) |
      (step_low_c & step_low_a);

  assign step_ws_next = step_ws4[STEP_W-1:0] ^ step_wc4[STEP_W-1:0] ^ step_addend;
  assign step_wc_next = {step_major, step_pos};

  // ---------------------------------------------------------------------------
  // On-the-fly conversion
  // ---------------------------------------------------------------------------
  // Q takes digit s and QM digit s - 1 at the weight u, as 2-bit fields.
  wire [STEP_W-1:0] step_mask_lo = step_mask;
  wire [STEP_W-1:0] step_mask_hi = step_mask1;
  wire [STEP_W-1:0] step_q_pick = step_neg ? step_qm : step_q;
  wire [STEP_W-1:0] step_qm_pick = step_pos ? step_q : step_qm;
  reg [1:0] step_q_digit;
  reg [1:0] step_qm_digit;

  always @* begin
    case ({
      step_pos, step_neg, step_two
    })
      3'b100:  step_q_digit = 2'd1;
      3'b101:  step_q_digit = 2'd2;
      3'b010:  step_q_digit = 2'd3;
      3'b011:  step_q_digit = 2'd2;
      default: step_q_digit = 2'd0;
    endcase
    step_qm_digit = step_q_digit - 2'd1;
  end

  assign step_q_next = step_q_pick | ({STEP_W{step_q_digit[0]}} & step_mask_lo) |
      ({STEP_W{step_q_digit[1]}} & step_mask_hi);
  assign step_qm_next = step_qm_pick | ({STEP_W{step_qm_digit[0]}} & step_mask_lo) |
      ({STEP_W{step_qm_digit[1]}} & step_mask_hi);

endmodule
