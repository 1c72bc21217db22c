// ============================================================================
// rdq_bmul_res.v : residue check of the binary product
// ============================================================================
module rdq_bmul_res (
    clk,
    rst_n,
    iss_flush,
    res_take_e2,
    res_mcand_e2,
    res_mplier_e2,
    res_busy,
    res_count,
    res_last,
    res_fma,
    res_cvt,
    res_mcand,
    res_mplier,
    res_mprev,
    res_acc_sum,
    res_acc_carry,
    res_low_carry,
    res_low,
    res_prod_r,
    res_fail_e6
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam integer RES_STEP = 18;
  localparam integer RES_CNT_W = 3;
  localparam integer RES_ACC_W = 115;
  localparam integer RES_LOW_KEEP = 108;
  localparam integer RES_LOW_W = RES_LOW_KEEP + RES_STEP;
  localparam integer RES_HELD_W = RDQ_BSIG_W - RES_STEP;

  // The accumulator pair holds the high product plus 2^114, at product bit
  // 240, and 2^240 is 1 modulo 15
  localparam [3:0] RES_ACC_CONST = 4'd14;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire iss_flush;

  input wire res_take_e2;
  input wire [RDQ_BSIG_W-1:0] res_mcand_e2;
  input wire [RDQ_BSIG_W-1:0] res_mplier_e2;

  input wire res_busy;
  input wire [RES_CNT_W-1:0] res_count;
  input wire res_last;
  input wire res_fma;
  input wire res_cvt;

  input wire [RDQ_BSIG_W-1:0] res_mcand;
  input wire [RES_STEP-1:0] res_mplier;
  input wire res_mprev;
  input wire [RES_ACC_W-1:0] res_acc_sum;
  input wire [RES_ACC_W-1:0] res_acc_carry;
  input wire res_low_carry;
  input wire [RES_LOW_KEEP-1:0] res_low;

  output reg [3:0] res_prod_r;
  output reg res_fail_e6;

  // ===========================================================================
  // E2: operand residues
  // ===========================================================================
  // The multiplier is taken apart where the first iteration leaves it: the
  // signed low chunk that E2 recodes, and the held part (bits 112 to 18
  // plus the borrow bit 17) that the later iterations read from the flops.
  wire [3:0] res_mcand_e2_r;
  wire [3:0] res_held_e2_r;
  wire [3:0] res_chunk_e2_r;

  rdq_res #(
      .WIDTH (RDQ_BSIG_W),
      .SIGNED(0)
  ) u_mcand_e2 (
      .res_dec  (1'b0),
      .res_value(res_mcand_e2),
      .res_out  (res_mcand_e2_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (RES_HELD_W),
      .SIGNED(0)
  ) u_held_e2 (
      .res_dec  (1'b0),
      .res_value(res_mplier_e2[RDQ_BSIG_W-1:RES_STEP]),
      .res_out  (res_held_e2_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (RES_STEP),
      .SIGNED(1)
  ) u_chunk_e2 (
      .res_dec  (1'b0),
      .res_value(res_mplier_e2[RES_STEP-1:0]),
      .res_out  (res_chunk_e2_r),
      .res_mod3 ()
  );

  reg [3:0] res_mcand_cap;
  reg [3:0] res_held_cap;
  reg [3:0] res_chunk_cap;
  reg res_borrow_cap;

  always @(posedge clk) begin
    if (res_take_e2) begin
      res_mcand_cap  <= res_mcand_e2_r;
      res_held_cap   <= res_held_e2_r;
      res_chunk_cap  <= res_chunk_e2_r;
      res_borrow_cap <= res_mplier_e2[RES_STEP-1];
    end
  end

  // ===========================================================================
  // Iterations 1 to 6: multiplier as read
  // ===========================================================================
  // The recoder's bits are copied flop to flop, so the running sum adds no
  // load to the array's path. Iteration i reads the signed chunk plus the
  // borrow bit, weighted 2^(18 (i - 1)), which is 1 or 4 modulo 15.
  reg [RES_STEP-1:0] res_copy;
  reg res_copy_prev;
  reg res_copy_even;
  reg res_copy_first;
  reg res_copy_live;

  always @(posedge clk) begin
    if (res_busy) begin
      res_copy       <= res_mplier;
      res_copy_prev  <= res_mprev;
      res_copy_even  <= ~res_count[0];
      res_copy_first <= res_count == {{(RES_CNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_copy_live <= 1'b0;
    end else begin
      res_copy_live <= res_busy & ~iss_flush;
    end
  end

  wire [3:0] res_copy_r;

  rdq_res #(
      .WIDTH (RES_STEP),
      .SIGNED(1)
  ) u_copy (
      .res_dec  (1'b0),
      .res_value(res_copy),
      .res_out  (res_copy_r),
      .res_mod3 ()
  );

  // Times 4 modulo 15 is a rotate by two bits
  wire [3:0] res_step_r = res_copy_even ? {res_copy_r[1:0], res_copy_r[3:2]} : res_copy_r;
  wire [3:0] res_step_prev = res_copy_even ? {1'b0, res_copy_prev, 2'b00} : {3'b000, res_copy_prev};

  reg [3:0] res_read;
  wire [3:0] res_read_base = res_copy_first ? 4'd0 : res_read;
  wire [3:0] res_read_next;

  rdq_res #(
      .WIDTH (12),
      .SIGNED(0)
  ) u_read (
      .res_dec  (1'b0),
      .res_value({res_read_base, res_step_r, res_step_prev}),
      .res_out  (res_read_next),
      .res_mod3 ()
  );

  always @(posedge clk) begin
    if (res_copy_live) begin
      res_read <= res_read_next;
    end
  end

  // The last iteration shifts product bits 17 to 0 out of the low part
  reg [RES_STEP-1:0] res_low_first;

  always @(posedge clk) begin
    if (res_last) begin
      res_low_first <= res_low[RES_STEP-1:0];
    end
  end

  // ===========================================================================
  // Stage 1: field residues after the last iteration
  // ===========================================================================
  // The flops hold the operation in this cycle only, because a multiply
  // started now loads them at its end. A decimal integer conversion runs
  // the array on operands it does not read and takes nothing from it, so
  // it is not judged.
  reg res_s1_live;
  reg res_s1_fma;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_s1_live <= 1'b0;
      res_s1_fma  <= 1'b0;
    end else begin
      res_s1_live <= res_last & ~res_cvt & ~iss_flush;
      res_s1_fma  <= res_fma;
    end
  end

  wire [3:0] res_sum_r;
  wire [3:0] res_carry_r;
  wire [3:0] res_low_r;
  wire [3:0] res_mcand_r;

  rdq_res #(
      .WIDTH (RES_ACC_W),
      .SIGNED(0)
  ) u_sum (
      .res_dec  (1'b0),
      .res_value(res_acc_sum),
      .res_out  (res_sum_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (RES_ACC_W),
      .SIGNED(0)
  ) u_carry (
      .res_dec  (1'b0),
      .res_value(res_acc_carry),
      .res_out  (res_carry_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (RES_LOW_W),
      .SIGNED(0)
  ) u_low (
      .res_dec  (1'b0),
      .res_value({res_low, res_low_first}),
      .res_out  (res_low_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (RDQ_BSIG_W),
      .SIGNED(0)
  ) u_mcand (
      .res_dec  (1'b0),
      .res_value(res_mcand),
      .res_out  (res_mcand_r),
      .res_mod3 ()
  );

  // ---------------------------------------------------------------------------
  // Held multiplier and its whole residue
  // ---------------------------------------------------------------------------
  // The captured residues have been held since E2, so the prediction is
  // formed here and the compare stage starts from it. Multiplier = 2^18
  // (held part) + signed low chunk, and 2^18 is 4 modulo 15.
  wire [3:0] res_held_r;
  wire [3:0] res_mplier_r;
  wire [3:0] res_pred_r;

  rdq_res #(
      .WIDTH (8),
      .SIGNED(0)
  ) u_held (
      .res_dec  (1'b0),
      .res_value({res_held_cap, 3'b000, res_borrow_cap}),
      .res_out  (res_held_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (8),
      .SIGNED(0)
  ) u_mplier (
      .res_dec  (1'b0),
      .res_value({res_held_r[1:0], res_held_r[3:2], res_chunk_cap}),
      .res_out  (res_mplier_r),
      .res_mod3 ()
  );

  rdq_res_mul u_pred (
      .res_dec(1'b0),
      .res_a  (res_mcand_cap),
      .res_b  (res_mplier_r),
      .res_out(res_pred_r)
  );

  reg [3:0] res_sum_s2;
  reg [3:0] res_carry_s2;
  reg res_cin_s2;
  reg [3:0] res_low_s2;
  reg [3:0] res_mcand_s2;
  reg [3:0] res_mcand_cap_s2;
  reg [3:0] res_held_s2;
  reg [3:0] res_pred_s2;

  always @(posedge clk) begin
    if (res_s1_live) begin
      res_sum_s2       <= res_sum_r;
      res_carry_s2     <= res_carry_r;
      res_cin_s2       <= res_low_carry;
      res_low_s2       <= res_low_r;
      res_mcand_s2     <= res_mcand_r;
      res_mcand_cap_s2 <= res_mcand_cap;
      res_held_s2      <= res_held_r;
      res_pred_s2      <= res_pred_r;
    end
  end

  // ===========================================================================
  // Stage 2: compare
  // ===========================================================================
  reg res_s2_live;
  reg res_s2_fma;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_s2_live <= 1'b0;
      res_s2_fma  <= 1'b0;
    end else begin
      res_s2_live <= res_s1_live & ~iss_flush;
      res_s2_fma  <= res_s1_fma;
    end
  end

  // ---------------------------------------------------------------------------
  // Product against the prediction
  // ---------------------------------------------------------------------------
  // Product = 2^126 (sum + carry + carry-in - 2^114) + low, and 2^126 is 4
  // modulo 15. The prediction goes in negated, so a good product sums to 0.
  wire [3:0] res_check_r;

  rdq_res #(
      .WIDTH (24),
      .SIGNED(0)
  ) u_check (
      .res_dec(1'b0),
      .res_value({
        res_sum_s2[1:0],
        res_sum_s2[3:2],
        res_carry_s2[1:0],
        res_carry_s2[3:2],
        1'b0,
        res_cin_s2,
        2'b00,
        RES_ACC_CONST,
        res_low_s2,
        ~res_pred_s2
      }),
      .res_out(res_check_r),
      .res_mod3()
  );

  // The FMA fold check takes the prediction, valid from the cycle after
  // this one until the next operation's compare
  always @(posedge clk) begin
    if (res_s2_live) begin
      res_prod_r <= res_pred_s2;
    end
  end

  wire res_bad_product = res_check_r != 4'd0;
  wire res_bad_mcand = res_mcand_s2 != res_mcand_cap_s2;
  wire res_bad_mplier = res_read != res_held_s2;
  wire res_bad = res_bad_product | res_bad_mcand | res_bad_mplier;

  // ---------------------------------------------------------------------------
  // E6 result
  // ---------------------------------------------------------------------------
  // An FMA hands over three cycles after its last iteration, a multiply or
  // an integer conversion in the next cycle
  reg [2:0] res_fma_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_fma_wait <= 3'b000;
      res_fail_e6  <= 1'b0;
    end else if (iss_flush) begin
      res_fma_wait <= 3'b000;
      res_fail_e6  <= 1'b0;
    end else begin
      res_fma_wait <= {res_fma_wait[1:0], res_s2_live & res_s2_fma & res_bad};
      res_fail_e6  <= (res_s2_live & ~res_s2_fma & res_bad) | res_fma_wait[2];
    end
  end

endmodule
