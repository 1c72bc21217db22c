// ============================================================================
// rdq_dmul_fold.v : decimal FMA addend fold and window select
// ============================================================================
module rdq_dmul_fold (
    clk,
    fold_load,
    fold_acc_sum,
    fold_acc_carry,
    fold_low,
    fold_d128,
    fold_ystar,
    fold_clamp,
    fold_prod_nz,
    fold_sub,
    fold_sign_p,
    fold_sign_a,
    fold_zero_sign,
    fold_base,
    fold_base_up,
    fold_floor,
    fold_floor_pos,
    fold_digits,
    fold_sticky,
    fold_sign,
    fold_exp,
    fold_sum,
    fold_sum_carry,
    fold_node_diff
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer FOLD_DIG_BITS = 4;
  localparam integer FOLD_DIG = 3 * RDQ_DIG34 + 2;
  localparam integer FOLD_W = FOLD_DIG_BITS * FOLD_DIG;
  localparam integer FOLD_PROD_DIG = 2 * RDQ_DIG34;
  localparam integer FOLD_HIGH_DIG = FOLD_DIG - FOLD_PROD_DIG - 1;
  localparam integer FOLD_LEVELS = 7;
  localparam integer FOLD_SPLIT = 4;
  localparam integer FOLD_SH_W = 7;
  localparam integer FOLD_LEAD_W = 1 << FOLD_SH_W;
  localparam integer FOLD_CNT_W = FOLD_SH_W + 1;
  localparam integer FOLD_EXT_DIG = FOLD_DIG + 1;
  localparam integer FOLD_EXT_W = FOLD_DIG_BITS * FOLD_EXT_DIG;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire fold_load;
  input wire [RDQ_COEF_W-1:0] fold_acc_sum;
  input wire [RDQ_DIG34-1:0] fold_acc_carry;
  input wire [RDQ_COEF_W-1:0] fold_low;
  input wire fold_d128;
  input wire [FOLD_W-1:0] fold_ystar;
  input wire fold_clamp;
  input wire fold_prod_nz;
  input wire fold_sub;
  input wire fold_sign_p;
  input wire fold_sign_a;
  input wire fold_zero_sign;
  input wire [RDQ_EXP_W-1:0] fold_base;
  input wire [RDQ_EXP_W-FOLD_SH_W-1:0] fold_base_up;
  input wire fold_floor;
  input wire [FOLD_SH_W-1:0] fold_floor_pos;
  output wire [RDQ_WIN_W-1:0] fold_digits;
  output wire fold_sticky;
  output wire fold_sign;
  output wire [RDQ_EXP_W-1:0] fold_exp;
  output wire [FOLD_W-1:0] fold_sum;
  output wire fold_sum_carry;
  output wire fold_node_diff;

  genvar digit;
  genvar level;

  // ===========================================================================
  // Fold cycle 1: product resolve
  // ===========================================================================
  wire [RDQ_COEF_W-1:0] fold_carry_digits;
  wire [RDQ_COEF_W-1:0] fold_high;

  // The product is below 10^68, so the high half never carries out
  /* verilator lint_off UNUSEDSIGNAL */
  wire fold_high_cout;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (digit = 0; digit < RDQ_DIG34; digit = digit + 1) begin : g_carry
      assign fold_carry_digits[digit*FOLD_DIG_BITS+:FOLD_DIG_BITS] = {
        3'b000, fold_acc_carry[digit]
      };
    end
  endgenerate

  rdq_dmul_cpa #(
      .DIGITS(RDQ_DIG34)
  ) u_resolve (
      .cpa_a   (fold_acc_sum),
      .cpa_b   (fold_carry_digits),
      .cpa_sum (fold_high),
      .cpa_cout(fold_high_cout)
  );

  // A clamped product is only its sticky digit
  wire [FOLD_W-1:0] fold_x_now = fold_clamp ?
      {{(FOLD_W - FOLD_DIG_BITS) {1'b0}}, 3'b000, fold_prod_nz} :
      {{(FOLD_DIG_BITS * FOLD_HIGH_DIG) {1'b0}}, fold_high, fold_low, {FOLD_DIG_BITS{1'b0}}};

  reg [FOLD_W-1:0] fold_x;

  always @(posedge clk) begin
    if (fold_load) fold_x <= fold_x_now;
  end

  // ===========================================================================
  // Fold cycles 2 and 3: compound adder
  // ===========================================================================
  // Each digit adds X to Y + 6 (or to 15 - Y) in binary. A digit generates
  // when it passes 15 and propagates at exactly 15. The carry tree is split
  // by its own register after level 4.
  wire [FOLD_DIG-1:0] fold_gen_now;
  wire [FOLD_DIG-1:0] fold_prop_now;
  wire [  FOLD_W-1:0] fold_raw_now;

  generate
    for (digit = 0; digit < FOLD_DIG; digit = digit + 1) begin : g_digit
      wire [FOLD_DIG_BITS:0] raw = {1'b0, fold_x[digit*FOLD_DIG_BITS+:FOLD_DIG_BITS]} +
          {1'b0, fold_ystar[digit*FOLD_DIG_BITS+:FOLD_DIG_BITS]};

      assign fold_raw_now[digit*FOLD_DIG_BITS+:FOLD_DIG_BITS] = raw[FOLD_DIG_BITS-1:0];
      assign fold_gen_now[digit] = raw[FOLD_DIG_BITS];
      assign fold_prop_now[digit] = &raw[FOLD_DIG_BITS-1:0];
    end
  endgenerate

  reg [  FOLD_W-1:0] fold_raw;
  reg [FOLD_DIG-1:0] fold_gen;
  reg [FOLD_DIG-1:0] fold_prop;

  always @(posedge clk) begin
    fold_raw  <= fold_raw_now;
    fold_gen  <= fold_gen_now;
    fold_prop <= fold_prop_now;
  end

  wire [FOLD_DIG-1:0] fold_carry0;
  wire [FOLD_DIG-1:0] fold_carry1;
  // The sum never leaves the field
  wire fold_cout0;
  wire fold_cout1;

  rdq_pfx #(
      .GROUPS(FOLD_DIG),
      .LEVELS(FOLD_LEVELS),
      .SPLIT (FOLD_SPLIT)
  ) u_pfx (
      .clk       (clk),
      .grp_gen   (fold_gen_now),
      .grp_prop  (fold_prop_now),
      .pfx_carry0(fold_carry0),
      .pfx_carry1(fold_carry1),
      .pfx_cout0 (fold_cout0),
      .pfx_cout1 (fold_cout1)
  );

  // ---------------------------------------------------------------------------
  // Carry tree copy
  // ---------------------------------------------------------------------------
  // A carry into a digit that sums to nine can change that digit by nine
  // without a carry out, which no residue sees. A second tree with its own
  // split register is compared with the first after the register. Synthesis
  // would merge the two trees, so the copy is kept apart.
  wire [FOLD_DIG-1:0] fold_copy_carry0;
  wire [FOLD_DIG-1:0] fold_copy_carry1;
  wire fold_copy_cout0;
  wire fold_copy_cout1;

  (* dont_touch = "true" *)
  rdq_pfx #(
      .GROUPS(FOLD_DIG),
      .LEVELS(FOLD_LEVELS),
      .SPLIT (FOLD_SPLIT)
  ) u_pfx_copy (
      .clk       (clk),
      .grp_gen   (fold_gen_now),
      .grp_prop  (fold_prop_now),
      .pfx_carry0(fold_copy_carry0),
      .pfx_carry1(fold_copy_carry1),
      .pfx_cout0 (fold_copy_cout0),
      .pfx_cout1 (fold_copy_cout1)
  );

  assign fold_node_diff = |{fold_carry0 ^ fold_copy_carry0, fold_carry1 ^ fold_copy_carry1,
                            fold_cout0 ^ fold_copy_cout0, fold_cout1 ^ fold_copy_cout1};
  assign fold_sum_carry = fold_cout1;

  // ---------------------------------------------------------------------------
  // Magnitude
  // ---------------------------------------------------------------------------
  // A digit that does not carry out still holds its +6 and gives it back.
  // For a difference, a carry out of sum + 1 means X >= Y and sum + 1 is
  // X - Y. Otherwise Y - X is the nines' complement of the sum.
  wire [  FOLD_W-1:0] fold_mag_now;
  wire [FOLD_DIG-1:0] fold_nz_now;

  generate
    for (digit = 0; digit < FOLD_DIG; digit = digit + 1) begin : g_mag
      wire [FOLD_DIG_BITS-1:0] raw = fold_raw[digit*FOLD_DIG_BITS+:FOLD_DIG_BITS];
      wire out0 = fold_gen[digit] | (fold_prop[digit] & fold_carry0[digit]);
      wire out1 = fold_gen[digit] | (fold_prop[digit] & fold_carry1[digit]);
      wire [FOLD_DIG_BITS-1:0] inc0 = raw + {3'b000, fold_carry0[digit]};
      wire [FOLD_DIG_BITS-1:0] inc1 = raw + {3'b000, fold_carry1[digit]};
      wire [FOLD_DIG_BITS-1:0] sum0 = out0 ? inc0 : inc0 - 4'd6;
      wire [FOLD_DIG_BITS-1:0] sum1 = out1 ? inc1 : inc1 - 4'd6;
      wire [FOLD_DIG_BITS-1:0] nines = 4'd9 - sum0;
      wire [FOLD_DIG_BITS-1:0] value = ~fold_sub ? sum0 : fold_cout1 ? sum1 : nines;

      assign fold_mag_now[digit*FOLD_DIG_BITS+:FOLD_DIG_BITS] = value;
      assign fold_nz_now[digit] = |value;
    end
  endgenerate

  wire fold_sign_now = fold_sub & ~fold_cout1 ? fold_sign_a : fold_sign_p;

  // ---------------------------------------------------------------------------
  // Leading-digit search vector
  // ---------------------------------------------------------------------------
  // Bit i stands for a window shift of i, which puts field digit P + i at
  // window position P + 1. Bit 0 is always set, so a short sum keeps its
  // lowest digit at position 2 or above, and the floor bit keeps the window
  // exponent at or above qmin - 35.
  wire [FOLD_LEAD_W-1:0] fold_lead_now;

  generate
    for (digit = 0; digit < FOLD_LEAD_W; digit = digit + 1) begin : g_lead
      localparam [FOLD_SH_W-1:0] INDEX = digit[FOLD_SH_W-1:0];
      wire from128;
      wire from64;

      if (digit + RDQ_DIG34 < FOLD_DIG) begin : g_in128
        assign from128 = fold_nz_now[digit+RDQ_DIG34];
      end else begin : g_out128
        assign from128 = 1'b0;
      end

      if (digit + RDQ_DIG16 < FOLD_DIG) begin : g_in64
        assign from64 = fold_nz_now[digit+RDQ_DIG16];
      end else begin : g_out64
        assign from64 = 1'b0;
      end

      assign fold_lead_now[digit] = (digit == 0) | (fold_d128 ? from128 : from64) |
          (fold_floor & (fold_floor_pos == INDEX));
    end
  endgenerate

  reg [FOLD_W-1:0] fold_mag;
  reg [FOLD_DIG-1:0] fold_nz;
  reg [FOLD_LEAD_W-1:0] fold_lead;
  reg fold_sign_held;

  always @(posedge clk) begin
    fold_mag       <= fold_mag_now;
    fold_nz        <= fold_nz_now;
    fold_lead      <= fold_lead_now;
    fold_sign_held <= fold_sign_now;
  end

  // ===========================================================================
  // Fold cycle 4: window
  // ===========================================================================
  // Bit 0 of the vector is set, so the count never reaches the width
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FOLD_CNT_W-1:0] fold_count;
  wire fold_lead_zero;
  /* verilator lint_on UNUSEDSIGNAL */

  rdq_lzc #(
      .WIDTH  (FOLD_LEAD_W),
      .COUNT_W(FOLD_CNT_W)
  ) u_lzc (
      .data (fold_lead),
      .count(fold_count),
      .zero (fold_lead_zero)
  );

  wire [FOLD_SH_W-1:0] fold_shift = ~fold_count[FOLD_SH_W-1:0];

  // ---------------------------------------------------------------------------
  // Barrel, 1 to 64 digits
  // ---------------------------------------------------------------------------
  // One wire per level, so that no level reads the vector it drives
  generate
    for (level = 0; level < FOLD_SH_W; level = level + 1) begin : g_level
      wire [FOLD_EXT_W-1:0] level_in;
      wire [FOLD_EXT_W-1:0] level_out;

      if (level == 0) begin : g_first
        assign level_in = {fold_mag, {FOLD_DIG_BITS{1'b0}}};
      end else begin : g_next
        assign level_in = g_level[level-1].level_out;
      end

      assign level_out = fold_shift[level] ? (level_in >> (FOLD_DIG_BITS << level)) : level_in;
    end
  endgenerate

  // The top field digits pass above the window only when the shift is wrong,
  // which the bound checker catches.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FOLD_EXT_W-1:0] fold_out = g_level[FOLD_SH_W-1].level_out;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fold_digits = fold_out[RDQ_WIN_W-1:0];
  assign fold_sum = fold_mag;

  // ---------------------------------------------------------------------------
  // Sticky, sign and exponent
  // ---------------------------------------------------------------------------
  // Field digit i lies below the window when i + 2 <= shift
  wire [FOLD_DIG-1:0] fold_below;

  generate
    for (digit = 0; digit < FOLD_DIG; digit = digit + 1) begin : g_below
      localparam integer LIMIT = digit + 2;
      if (LIMIT < FOLD_LEAD_W) begin : g_reach
        localparam [FOLD_SH_W-1:0] LIMIT_W = LIMIT[FOLD_SH_W-1:0];
        assign fold_below[digit] = fold_nz[digit] & (fold_shift >= LIMIT_W);
      end else begin : g_never
        assign fold_below[digit] = 1'b0;
      end
    end
  endgenerate

  wire fold_zero = ~|fold_nz;

  assign fold_sticky = |fold_below;
  assign fold_sign   = fold_zero ? fold_zero_sign : fold_sign_held;

  // Carry-select on the upper exponent bits, which keeps the add after the
  // count to seven bits
  wire [FOLD_SH_W:0] fold_exp_low = {1'b0, fold_base[FOLD_SH_W-1:0]} + {1'b0, fold_shift};

  assign fold_exp = {
    fold_exp_low[FOLD_SH_W] ? fold_base_up : fold_base[RDQ_EXP_W-1:FOLD_SH_W],
    fold_exp_low[FOLD_SH_W-1:0]
  };

endmodule
