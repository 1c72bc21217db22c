// ============================================================================
// rdq_bmul_cres.v : modulo 3 check of the decimal integer conversions
// ============================================================================
module rdq_bmul_cres (
    clk,
    rst_n,
    iss_flush,
    cres_start_e2,
    cres_to_dec_e2,
    cres_neg_e2,
    cres_host_e2,
    cres_digits_e2,
    cres_done,
    cres_to_dec,
    cres_bcd,
    cres_acc,
    cres_fail_e6
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer CRES_INT_W = 80;
  localparam integer CRES_ACC_W = 67;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire iss_flush;

  input wire cres_start_e2;
  input wire cres_to_dec_e2;
  input wire cres_neg_e2;
  input wire [RDQ_HOST_W-1:0] cres_host_e2;
  input wire [CRES_INT_W-1:0] cres_digits_e2;

  input wire cres_done;
  input wire cres_to_dec;
  input wire [CRES_INT_W-1:0] cres_bcd;
  input wire [CRES_ACC_W-1:0] cres_acc;

  output reg cres_fail_e6;

  // ===========================================================================
  // E2: source residue
  // ===========================================================================
  // An integer source is converted as its magnitude, 2^64 - host when it is
  // negative, and 2^64 is 1 modulo 15. A decimal source is converted as
  // the integer digits of its shifted coefficient.
  wire [3:0] cres_host_r;
  wire [1:0] cres_mag_mod3;
  wire [1:0] cres_digits_mod3;

  rdq_res #(
      .WIDTH (RDQ_HOST_W),
      .SIGNED(0)
  ) u_host (
      .res_dec  (1'b0),
      .res_value(cres_host_e2),
      .res_out  (cres_host_r),
      .res_mod3 ()
  );

  rdq_res #(
      .WIDTH (8),
      .SIGNED(0)
  ) u_mag (
      .res_dec  (1'b0),
      .res_value(cres_neg_e2 ? {4'd1, ~cres_host_r} : {4'd0, cres_host_r}),
      .res_out  (),
      .res_mod3 (cres_mag_mod3)
  );

  rdq_res #(
      .WIDTH (CRES_INT_W),
      .SIGNED(0)
  ) u_digits (
      .res_dec  (1'b1),
      .res_value(cres_digits_e2),
      .res_out  (),
      .res_mod3 (cres_digits_mod3)
  );

  reg [1:0] cres_source_cap;

  always @(posedge clk) begin
    if (cres_start_e2) begin
      cres_source_cap <= cres_to_dec_e2 ? cres_mag_mod3 : cres_digits_mod3;
    end
  end

  // ===========================================================================
  // Stage 1: result residue after the last step
  // ===========================================================================
  // The result flops hold the operation in this cycle only, because a
  // conversion started now loads them at its end.
  reg cres_s1_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cres_s1_live <= 1'b0;
    end else begin
      cres_s1_live <= cres_done & ~iss_flush;
    end
  end

  wire [1:0] cres_bcd_mod3;
  wire [1:0] cres_acc_mod3;

  rdq_res #(
      .WIDTH (CRES_INT_W),
      .SIGNED(0)
  ) u_bcd (
      .res_dec  (1'b1),
      .res_value(cres_bcd),
      .res_out  (),
      .res_mod3 (cres_bcd_mod3)
  );

  rdq_res #(
      .WIDTH (CRES_ACC_W),
      .SIGNED(0)
  ) u_acc (
      .res_dec  (1'b0),
      .res_value(cres_acc),
      .res_out  (),
      .res_mod3 (cres_acc_mod3)
  );

  reg [1:0] cres_result_s2;
  reg [1:0] cres_source_s2;

  always @(posedge clk) begin
    if (cres_s1_live) begin
      cres_result_s2 <= cres_to_dec ? cres_bcd_mod3 : cres_acc_mod3;
      cres_source_s2 <= cres_source_cap;
    end
  end

  // ===========================================================================
  // Stage 2: compare
  // ===========================================================================
  reg cres_s2_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cres_s2_live <= 1'b0;
      cres_fail_e6 <= 1'b0;
    end else if (iss_flush) begin
      cres_s2_live <= 1'b0;
      cres_fail_e6 <= 1'b0;
    end else begin
      cres_s2_live <= cres_s1_live;
      cres_fail_e6 <= cres_s2_live & (cres_result_s2 != cres_source_s2);
    end
  end

endmodule
