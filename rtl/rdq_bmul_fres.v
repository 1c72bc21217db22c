// ============================================================================
// rdq_bmul_fres.v : residue check of the FMA fold
// ============================================================================
module rdq_bmul_fres (
    clk,
    rst_n,
    iss_flush,
    fres_load,
    fres_pzero,
    fres_dom,
    fres_prod_r,
    fres_f1_valid,
    fres_f1_cfield,
    fres_f1_sub,
    fres_f1_carry0,
    fres_f1_carry1,
    fres_f2_valid,
    fres_f2_carry0,
    fres_f2_carry1,
    fres_f2_neg,
    fres_f3_valid,
    fres_f3_mag,
    fres_fail_e6
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer FRES_FIELD_W = 3 * RDQ_BSIG_W + 2;
  localparam integer FRES_SUM_W = FRES_FIELD_W + 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire iss_flush;

  input wire fres_load;
  input wire fres_pzero;
  input wire fres_dom;
  input wire [3:0] fres_prod_r;

  input wire fres_f1_valid;
  input wire [FRES_SUM_W-1:0] fres_f1_cfield;
  input wire fres_f1_sub;
  input wire fres_f1_carry0;
  input wire fres_f1_carry1;

  input wire fres_f2_valid;
  input wire fres_f2_carry0;
  input wire fres_f2_carry1;
  input wire fres_f2_neg;

  input wire fres_f3_valid;
  input wire [FRES_SUM_W-1:0] fres_f3_mag;

  output reg fres_fail_e6;

  // ===========================================================================
  // Product field
  // ===========================================================================
  // The product enters the field one bit up, or as the stand-in unit at
  // bit 1 under a dominant addend, or not at all for a zero product. Its
  // residue is the multiplier check's prediction, so the placement and the
  // F1 flops are covered too.
  reg fres_pzero_f1;
  reg fres_dom_f1;

  always @(posedge clk) begin
    if (fres_load) begin
      fres_pzero_f1 <= fres_pzero;
      fres_dom_f1   <= fres_dom;
    end
  end

  // ===========================================================================
  // F1: residue of the aligned addend
  // ===========================================================================
  // The low half's carry-outs are registered twice, and the copies meet in
  // F2.
  wire [3:0] fres_c_r;

  rdq_res #(
      .WIDTH (FRES_SUM_W),
      .SIGNED(0)
  ) u_cfield (
      .res_dec  (1'b0),
      .res_value(fres_f1_cfield),
      .res_out  (fres_c_r),
      .res_mod3 ()
  );

  reg fres_pzero_f2;
  reg fres_dom_f2;
  reg [3:0] fres_c_f2;
  reg fres_sub_f2;
  reg fres_carry0_copy;
  reg fres_carry1_copy;

  // The carry copies must stay registers of their own, because synthesis
  // would otherwise join them with the fold's equal carry flops.
  (* dont_touch = "true" *)
  always @(posedge clk) begin
    if (fres_f1_valid) begin
      fres_pzero_f2    <= fres_pzero_f1;
      fres_dom_f2      <= fres_dom_f1;
      fres_c_f2        <= fres_c_r;
      fres_sub_f2      <= fres_f1_sub;
      fres_carry0_copy <= fres_f1_carry0;
      fres_carry1_copy <= fres_f1_carry1;
    end
  end

  // ===========================================================================
  // F2: carry copies and sign detection
  // ===========================================================================
  reg fres_pzero_f3;
  reg fres_dom_f3;
  reg [3:0] fres_c_f3;
  reg fres_sub_f3;
  reg fres_neg_f3;
  reg fres_carry_bad_f3;

  always @(posedge clk) begin
    if (fres_f2_valid) begin
      fres_pzero_f3 <= fres_pzero_f2;
      fres_dom_f3 <= fres_dom_f2;
      fres_c_f3 <= fres_c_f2;
      fres_sub_f3 <= fres_sub_f2;
      fres_neg_f3 <= fres_f2_neg;
      fres_carry_bad_f3 <= (fres_f2_carry0 != fres_carry0_copy) |
          (fres_f2_carry1 != fres_carry1_copy);
    end
  end

  // ===========================================================================
  // F3: residue of the magnitude
  // ===========================================================================
  wire [3:0] fres_mag_r;

  rdq_res #(
      .WIDTH (FRES_SUM_W),
      .SIGNED(0)
  ) u_mag (
      .res_dec  (1'b0),
      .res_value(fres_f3_mag),
      .res_out  (fres_mag_r),
      .res_mod3 ()
  );

  // Times 2 modulo 15 is a rotate by one bit
  wire [3:0] fres_p_r = fres_pzero_f3 ? 4'd0 : fres_dom_f3 ? 4'd2 :
      {fres_prod_r[2:0], fres_prod_r[3]};

  reg [3:0] fres_mag_e4;
  reg [3:0] fres_p_e4;
  reg [3:0] fres_c_e4;
  reg fres_sub_e4;
  reg fres_neg_e4;
  reg fres_carry_bad_e4;

  always @(posedge clk) begin
    if (fres_f3_valid) begin
      fres_mag_e4       <= fres_mag_r;
      fres_p_e4         <= fres_p_r;
      fres_c_e4         <= fres_c_f3;
      fres_sub_e4       <= fres_sub_f3;
      fres_neg_e4       <= fres_neg_f3;
      fres_carry_bad_e4 <= fres_carry_bad_f3;
    end
  end

  // ===========================================================================
  // E4: compare
  // ===========================================================================
  // Both fields lie below 2^342 and so does their sum, so an addition is
  // exact. A subtraction runs modulo 2^343, and the sign detection gives
  // the wrap: the magnitude is P - C, or C - P when the sum was negative.
  // The negated residues go in as ones' complements.
  wire fres_keep_p = fres_sub_e4 & fres_neg_e4;
  wire fres_keep_c = fres_sub_e4 & ~fres_neg_e4;
  wire [3:0] fres_p_term = fres_keep_p ? fres_p_e4 : ~fres_p_e4;
  wire [3:0] fres_c_term = fres_keep_c ? fres_c_e4 : ~fres_c_e4;
  wire [3:0] fres_check_r;

  rdq_res #(
      .WIDTH (12),
      .SIGNED(0)
  ) u_check (
      .res_dec  (1'b0),
      .res_value({fres_mag_e4, fres_p_term, fres_c_term}),
      .res_out  (fres_check_r),
      .res_mod3 ()
  );

  reg fres_e4_live;
  reg fres_e5_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fres_e4_live <= 1'b0;
      fres_e5_bad  <= 1'b0;
      fres_fail_e6 <= 1'b0;
    end else if (iss_flush) begin
      fres_e4_live <= 1'b0;
      fres_e5_bad  <= 1'b0;
      fres_fail_e6 <= 1'b0;
    end else begin
      fres_e4_live <= fres_f3_valid;
      fres_e5_bad  <= fres_e4_live & ((fres_check_r != 4'd0) | fres_carry_bad_e4);
      fres_fail_e6 <= fres_e5_bad;
    end
  end

endmodule
