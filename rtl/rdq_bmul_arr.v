// ============================================================================
// rdq_bmul_arr.v : radix-4 Booth iteration of the binary multiplier
// ============================================================================
module rdq_bmul_arr (
    arr_mcand,
    arr_sel_one,
    arr_sel_two,
    arr_sel_neg,
    arr_acc_sum,
    arr_acc_carry,
    arr_low_cin,
    arr_next_sum,
    arr_next_carry,
    arr_low,
    arr_low_cout
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer ARR_ROWS = 9;
  localparam integer ARR_STEP = 2 * ARR_ROWS;
  localparam integer ARR_MAG_W = RDQ_BSIG_W + 1;
  localparam integer ARR_ROW_W = ARR_MAG_W + 2;
  localparam integer ARR_CSA_W = ARR_ROW_W + ARR_STEP - 1;
  localparam integer ARR_ACC_W = ARR_CSA_W - ARR_STEP;
  localparam integer ARR_NEG_W = ARR_STEP - 1;

  input wire [RDQ_BSIG_W-1:0] arr_mcand;
  input wire [ARR_ROWS-1:0] arr_sel_one;
  input wire [ARR_ROWS-1:0] arr_sel_two;
  input wire [ARR_ROWS-1:0] arr_sel_neg;
  input wire [ARR_ACC_W-1:0] arr_acc_sum;
  input wire [ARR_ACC_W-1:0] arr_acc_carry;
  input wire arr_low_cin;
  output wire [ARR_ACC_W-1:0] arr_next_sum;
  output wire [ARR_ACC_W-1:0] arr_next_carry;
  output wire [ARR_STEP-1:0] arr_low;
  output wire arr_low_cout;

  genvar row;

  // ---------------------------------------------------------------------------
  // Booth select
  // ---------------------------------------------------------------------------
  // Row k is {1, ~neg, +/-m} at bit 2k with the negate unit in the neg
  // vector. The rows' constants and the 2^114 that the accumulator brings in
  // add up to exactly 2^132, so every input is non-negative and the sum is
  // exact in 133 bits without any sign extension.
  wire [ARR_MAG_W-1:0] arr_one = {1'b0, arr_mcand};
  wire [ARR_MAG_W-1:0] arr_two = {arr_mcand, 1'b0};
  wire [ARR_CSA_W*ARR_ROWS-1:0] arr_rows;
  wire [ARR_NEG_W-1:0] arr_neg;

  generate
    for (row = 0; row < ARR_ROWS; row = row + 1) begin : g_row
      wire sel_one = arr_sel_one[row];
      wire sel_two = arr_sel_two[row];
      wire neg = arr_sel_neg[row];
      wire [ARR_MAG_W-1:0] mag = ({ARR_MAG_W{sel_one}} & arr_one) | ({ARR_MAG_W{sel_two}} & arr_two);
      wire [ARR_MAG_W-1:0] pick = mag ^ {ARR_MAG_W{neg}};
      wire [ARR_ROW_W-1:0] field = {1'b1, ~neg, pick};

      assign arr_rows[row*ARR_CSA_W+:ARR_CSA_W] = {{(ARR_CSA_W - ARR_ROW_W) {1'b0}}, field} << (2 * row);

      if (row < ARR_ROWS - 1) begin : g_neg
        assign arr_neg[2*row]   = neg;
        assign arr_neg[2*row+1] = 1'b0;
      end else begin : g_neg_last
        assign arr_neg[2*row] = neg;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Compression, 12 rows to 2
  // ---------------------------------------------------------------------------
  // The accumulator pair comes from flops and the negate units straight from
  // the select, both well ahead of the Booth rows. They are compressed apart
  // and join the rows' tree at level 3, so the rows pass five counter levels.
  wire [ARR_CSA_W-1:0] arr_in_acc_sum = {{ARR_STEP{1'b0}}, arr_acc_sum};
  wire [ARR_CSA_W-1:0] arr_in_acc_carry = {{ARR_STEP{1'b0}}, arr_acc_carry};
  wire [ARR_CSA_W-1:0] arr_in_neg = {{(ARR_CSA_W - ARR_NEG_W) {1'b0}}, arr_neg};

  // Level 0: accumulator pair and negate units
  wire [ARR_CSA_W-1:0] l0_s0;
  wire [ARR_CSA_W-1:0] l0_c0;

  rdq_bmul_csa #(
      .CSA_W(ARR_CSA_W)
  ) u_l0_0 (
      .csa_a    (arr_in_neg),
      .csa_b    (arr_in_acc_sum),
      .csa_c    (arr_in_acc_carry),
      .csa_sum  (l0_s0),
      .csa_carry(l0_c0)
  );

  // Level 1: three 3:2 counters over the nine rows
  wire [ARR_CSA_W-1:0] l1_s0;
  wire [ARR_CSA_W-1:0] l1_c0;
  wire [ARR_CSA_W-1:0] l1_s1;
  wire [ARR_CSA_W-1:0] l1_c1;
  wire [ARR_CSA_W-1:0] l1_s2;
  wire [ARR_CSA_W-1:0] l1_c2;

  rdq_bmul_csa #(
      .CSA_W(ARR_CSA_W)
  ) u_l1_0 (
      .csa_a    (arr_rows[0*ARR_CSA_W+:ARR_CSA_W]),
      .csa_b    (arr_rows[1*ARR_CSA_W+:ARR_CSA_W]),
      .csa_c    (arr_rows[2*ARR_CSA_W+:ARR_CSA_W]),
      .csa_sum  (l1_s0),
      .csa_carry(l1_c0)
  );

  rdq_bmul_csa #(
      .CSA_W(ARR_CSA_W)
  ) u_l1_1 (
      .csa_a    (arr_rows[3*ARR_CSA_W+:ARR_CSA_W]),
      .csa_b    (arr_rows[4*ARR_CSA_W+:ARR_CSA_W]),
      .csa_c    (arr_rows[5*ARR_CSA_W+:ARR_CSA_W]),
      .csa_sum  (l1_s1),
      .csa_carry(l1_c1)
  );

  rdq_bmul_csa #(
      .CSA_W(ARR_CSA_W)
  ) u_l1_2 (
      .csa_a    (arr_rows[6*ARR_CSA_W+:ARR_CSA_W]),
      .csa_b    (arr_rows[7*ARR_CSA_W+:ARR_CSA_W]),
      .csa_c    (arr_rows[8*ARR_CSA_W+:ARR_CSA_W]),
      .csa_sum  (l1_s2),
      .csa_carry(l1_c2)
  );

  // 8:2 counter: the six level-1 vectors, then the level-0 pair at level 3
  wire [ARR_CSA_W-1:0] l2_s0;
  wire [ARR_CSA_W-1:0] l2_c0;
  wire [ARR_CSA_W-1:0] l2_s1;
  wire [ARR_CSA_W-1:0] l2_c1;
  wire [ARR_CSA_W-1:0] l3_s0;
  wire [ARR_CSA_W-1:0] l3_c0;
  wire [ARR_CSA_W-1:0] l3_s1;
  wire [ARR_CSA_W-1:0] l3_c1;
  wire [ARR_CSA_W-1:0] l4_s0;
  wire [ARR_CSA_W-1:0] l4_c0;
  wire [ARR_CSA_W-1:0] l5_s0;
  wire [ARR_CSA_W-1:0] l5_c0;

  rdq_bmul_csa #(
      .CSA_W(ARR_CSA_W)
  ) u_l2_0 (
      .csa_a    (l1_s0),
      .csa_b    (l1_c0),
      .csa_c    (l1_s1),
      .csa_sum  (l2_s0),
      .csa_carry(l2_c0)
  );

  rdq_bmul_csa #(
      .CSA_W(ARR_CSA_W)
  ) u_l2_1 (
      .csa_a    (l1_c1),
      .csa_b    (l1_s2),
      .csa_c    (l1_c2),
      .csa_sum  (l2_s1),
      .csa_carry(l2_c1)
  );

  rdq_bmul_csa #(
      .CSA_W(ARR_CSA_W)
  ) u_l3_0 (
      .csa_a    (l2_s0),
      .csa_b    (l2_c0),
      .csa_c    (l2_s1),
      .csa_sum  (l3_s0),
      .csa_carry(l3_c0)
  );

  rdq_bmul_csa #(
      .CSA_W(ARR_CSA_W)
  ) u_l3_1 (
      .csa_a    (l2_c1),
      .csa_b    (l0_s0),
      .csa_c    (l0_c0),
      .csa_sum  (l3_s1),
      .csa_carry(l3_c1)
  );

  rdq_bmul_csa #(
      .CSA_W(ARR_CSA_W)
  ) u_l4_0 (
      .csa_a    (l3_s0),
      .csa_b    (l3_c0),
      .csa_c    (l3_s1),
      .csa_sum  (l4_s0),
      .csa_carry(l4_c0)
  );

  rdq_bmul_csa #(
      .CSA_W(ARR_CSA_W)
  ) u_l5_0 (
      .csa_a    (l4_s0),
      .csa_b    (l4_c0),
      .csa_c    (l3_c1),
      .csa_sum  (l5_s0),
      .csa_carry(l5_c0)
  );

  // ---------------------------------------------------------------------------
  // Low resolve and shift
  // ---------------------------------------------------------------------------
  wire [ARR_STEP:0] arr_low_full = {1'b0, l5_s0[ARR_STEP-1:0]} + {1'b0, l5_c0[ARR_STEP-1:0]} +
      {{ARR_STEP{1'b0}}, arr_low_cin};

  assign arr_low = arr_low_full[ARR_STEP-1:0];
  assign arr_low_cout = arr_low_full[ARR_STEP];
  assign arr_next_sum = l5_s0[ARR_CSA_W-1:ARR_STEP];
  assign arr_next_carry = l5_c0[ARR_CSA_W-1:ARR_STEP];

endmodule
