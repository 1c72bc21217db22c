// ============================================================================
// rdq_bmul_xsm.v : serial power-of-five multiplier, 18 bits a cycle
// ============================================================================
module rdq_bmul_xsm (
    clk,
    xsm_load,
    xsm_step,
    xsm_f,
    xsm_p,
    xsm_chunk,
    xsm_prev,
    xsm_f_chunk,
    xsm_f_prev,
    xsm_p_held
);
  `include "rdq_defs.vh"
  `include "rdq_xcv.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer XSM_ROWS = 9;
  localparam integer XSM_STEP = 2 * XSM_ROWS;
  localparam integer XSM_MAG_W = RDQ_XCV_P5_W + 1;
  localparam integer XSM_ROW_W = XSM_MAG_W + 2;
  localparam integer XSM_CSA_W = XSM_ROW_W + XSM_STEP - 1;
  localparam integer XSM_ACC_W = XSM_CSA_W - XSM_STEP;
  localparam integer XSM_NEG_W = XSM_STEP - 1;

  // The accumulator carries 2^148, which completes the rows' constants to
  // 2^166, as in the multiplier array
  localparam [XSM_ACC_W-1:0] XSM_ACC_INIT = {1'b1, {(XSM_ACC_W - 1) {1'b0}}};

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire xsm_load;
  input wire xsm_step;
  input wire [RDQ_XCV_W-1:0] xsm_f;
  input wire [RDQ_XCV_P5_W-1:0] xsm_p;

  output reg [XSM_STEP-1:0] xsm_chunk;
  output reg xsm_prev;

  // Flops that the residue check reads
  output wire [XSM_STEP-1:0] xsm_f_chunk;
  output wire xsm_f_prev;
  output wire [RDQ_XCV_P5_W-1:0] xsm_p_held;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  reg [RDQ_XCV_W-1:0] xsm_mplier;
  reg xsm_mprev;
  reg [RDQ_XCV_P5_W-1:0] xsm_mcand;
  reg [XSM_ACC_W-1:0] xsm_acc_sum;
  reg [XSM_ACC_W-1:0] xsm_acc_carry;
  reg xsm_low_carry;

  assign xsm_f_chunk = xsm_mplier[XSM_STEP-1:0];
  assign xsm_f_prev  = xsm_mprev;
  assign xsm_p_held  = xsm_mcand;

  genvar row;

  // ---------------------------------------------------------------------------
  // Booth rows
  // ---------------------------------------------------------------------------
  // Each row is {1, ~neg, +/-m} at bit 2k with the negate unit in its own
  // vector, so every input of the counters is non-negative.
  wire [XSM_STEP:0] xsm_bits = {xsm_mplier[XSM_STEP-1:0], xsm_mprev};
  wire [XSM_MAG_W-1:0] xsm_one = {1'b0, xsm_mcand};
  wire [XSM_MAG_W-1:0] xsm_two = {xsm_mcand, 1'b0};
  wire [XSM_CSA_W*XSM_ROWS-1:0] xsm_rows;
  wire [XSM_NEG_W-1:0] xsm_neg;

  generate
    for (row = 0; row < XSM_ROWS; row = row + 1) begin : g_row
      wire [2:0] bits = xsm_bits[2*row+:3];
      wire sel_one = bits[0] ^ bits[1];
      wire sel_two = (bits[2] & ~bits[1] & ~bits[0]) | (~bits[2] & bits[1] & bits[0]);
      wire neg = bits[2] & ~(bits[1] & bits[0]);
      wire [XSM_MAG_W-1:0] mag = ({XSM_MAG_W{sel_one}} & xsm_one) | ({XSM_MAG_W{sel_two}} & xsm_two);
      wire [XSM_MAG_W-1:0] pick = mag ^ {XSM_MAG_W{neg}};
      wire [XSM_ROW_W-1:0] field = {1'b1, ~neg, pick};

      assign xsm_rows[row*XSM_CSA_W+:XSM_CSA_W] = {{(XSM_CSA_W - XSM_ROW_W) {1'b0}}, field} << (2 * row);

      if (row < XSM_ROWS - 1) begin : g_neg
        assign xsm_neg[2*row]   = neg;
        assign xsm_neg[2*row+1] = 1'b0;
      end else begin : g_neg_last
        assign xsm_neg[2*row] = neg;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Compression, 12 rows to 2
  // ---------------------------------------------------------------------------
  wire [XSM_CSA_W-1:0] xsm_in_sum = {{XSM_STEP{1'b0}}, xsm_acc_sum};
  wire [XSM_CSA_W-1:0] xsm_in_carry = {{XSM_STEP{1'b0}}, xsm_acc_carry};
  wire [XSM_CSA_W-1:0] xsm_in_neg = {{(XSM_CSA_W - XSM_NEG_W) {1'b0}}, xsm_neg};

  wire [XSM_CSA_W-1:0] l1_s0;
  wire [XSM_CSA_W-1:0] l1_c0;
  wire [XSM_CSA_W-1:0] l1_s1;
  wire [XSM_CSA_W-1:0] l1_c1;
  wire [XSM_CSA_W-1:0] l1_s2;
  wire [XSM_CSA_W-1:0] l1_c2;
  wire [XSM_CSA_W-1:0] l2_s0;
  wire [XSM_CSA_W-1:0] l2_c0;
  wire [XSM_CSA_W-1:0] l2_s1;
  wire [XSM_CSA_W-1:0] l2_c1;
  wire [XSM_CSA_W-1:0] l3_s0;
  wire [XSM_CSA_W-1:0] l3_c0;
  wire [XSM_CSA_W-1:0] l3_s1;
  wire [XSM_CSA_W-1:0] l3_c1;
  wire [XSM_CSA_W-1:0] l4_s0;
  wire [XSM_CSA_W-1:0] l4_c0;
  wire [XSM_CSA_W-1:0] l4_s1;
  wire [XSM_CSA_W-1:0] l4_c1;
  wire [XSM_CSA_W-1:0] l5_s0;
  wire [XSM_CSA_W-1:0] l5_c0;

  rdq_bmul_csa #(
      .CSA_W(XSM_CSA_W)
  ) u_l1_0 (
      .csa_a    (xsm_rows[0*XSM_CSA_W+:XSM_CSA_W]),
      .csa_b    (xsm_rows[1*XSM_CSA_W+:XSM_CSA_W]),
      .csa_c    (xsm_rows[2*XSM_CSA_W+:XSM_CSA_W]),
      .csa_sum  (l1_s0),
      .csa_carry(l1_c0)
  );

  rdq_bmul_csa #(
      .CSA_W(XSM_CSA_W)
  ) u_l1_1 (
      .csa_a    (xsm_rows[3*XSM_CSA_W+:XSM_CSA_W]),
      .csa_b    (xsm_rows[4*XSM_CSA_W+:XSM_CSA_W]),
      .csa_c    (xsm_rows[5*XSM_CSA_W+:XSM_CSA_W]),
      .csa_sum  (l1_s1),
      .csa_carry(l1_c1)
  );

  rdq_bmul_csa #(
      .CSA_W(XSM_CSA_W)
  ) u_l1_2 (
      .csa_a    (xsm_rows[6*XSM_CSA_W+:XSM_CSA_W]),
      .csa_b    (xsm_rows[7*XSM_CSA_W+:XSM_CSA_W]),
      .csa_c    (xsm_rows[8*XSM_CSA_W+:XSM_CSA_W]),
      .csa_sum  (l1_s2),
      .csa_carry(l1_c2)
  );

  rdq_bmul_csa #(
      .CSA_W(XSM_CSA_W)
  ) u_l2_0 (
      .csa_a    (l1_s0),
      .csa_b    (l1_c0),
      .csa_c    (l1_s1),
      .csa_sum  (l2_s0),
      .csa_carry(l2_c0)
  );

  rdq_bmul_csa #(
      .CSA_W(XSM_CSA_W)
  ) u_l2_1 (
      .csa_a    (l1_c1),
      .csa_b    (l1_s2),
      .csa_c    (l1_c2),
      .csa_sum  (l2_s1),
      .csa_carry(l2_c1)
  );

  rdq_bmul_csa #(
      .CSA_W(XSM_CSA_W)
  ) u_l3_0 (
      .csa_a    (l2_s0),
      .csa_b    (l2_c0),
      .csa_c    (l2_s1),
      .csa_sum  (l3_s0),
      .csa_carry(l3_c0)
  );

  rdq_bmul_csa #(
      .CSA_W(XSM_CSA_W)
  ) u_l3_1 (
      .csa_a    (l2_c1),
      .csa_b    (xsm_in_neg),
      .csa_c    (xsm_in_sum),
      .csa_sum  (l3_s1),
      .csa_carry(l3_c1)
  );

  rdq_bmul_csa #(
      .CSA_W(XSM_CSA_W)
  ) u_l4_0 (
      .csa_a    (l3_s0),
      .csa_b    (l3_c0),
      .csa_c    (l3_s1),
      .csa_sum  (l4_s0),
      .csa_carry(l4_c0)
  );

  rdq_bmul_csa #(
      .CSA_W(XSM_CSA_W)
  ) u_l4_1 (
      .csa_a    (l4_s0),
      .csa_b    (l4_c0),
      .csa_c    (l3_c1),
      .csa_sum  (l4_s1),
      .csa_carry(l4_c1)
  );

  rdq_bmul_csa #(
      .CSA_W(XSM_CSA_W)
  ) u_l5_0 (
      .csa_a    (l4_s1),
      .csa_b    (l4_c1),
      .csa_c    (xsm_in_carry),
      .csa_sum  (l5_s0),
      .csa_carry(l5_c0)
  );

  // ---------------------------------------------------------------------------
  // Low resolve
  // ---------------------------------------------------------------------------
  wire [XSM_STEP:0] xsm_low_full = {1'b0, l5_s0[XSM_STEP-1:0]} + {1'b0, l5_c0[XSM_STEP-1:0]} +
      {{XSM_STEP{1'b0}}, xsm_low_carry};

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // The Booth digit above the last chunk needs the chunk's top bit, so it
  // is kept beside the output.
  always @(posedge clk) begin
    if (xsm_load) begin
      xsm_mplier    <= xsm_f;
      xsm_mprev     <= 1'b0;
      xsm_mcand     <= xsm_p;
      xsm_acc_sum   <= XSM_ACC_INIT;
      xsm_acc_carry <= {XSM_ACC_W{1'b0}};
      xsm_low_carry <= 1'b0;
      xsm_chunk     <= {XSM_STEP{1'b0}};
      xsm_prev      <= 1'b0;
    end else if (xsm_step) begin
      xsm_mplier    <= {{XSM_STEP{1'b0}}, xsm_mplier[RDQ_XCV_W-1:XSM_STEP]};
      xsm_mprev     <= xsm_mplier[XSM_STEP-1];
      xsm_acc_sum   <= l5_s0[XSM_CSA_W-1:XSM_STEP];
      xsm_acc_carry <= l5_c0[XSM_CSA_W-1:XSM_STEP];
      xsm_low_carry <= xsm_low_full[XSM_STEP];
      xsm_chunk     <= xsm_low_full[XSM_STEP-1:0];
      xsm_prev      <= xsm_chunk[XSM_STEP-1];
    end
  end

endmodule
