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
    cres_step,
    cres_done,
    cres_to_dec,
    cres_bcd,
    cres_acc,
    cres_mag,
    cres_fail_e6
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer CRES_INT_W = 80;
  localparam integer CRES_ACC_W = 67;
  localparam integer CRES_MAG_W = 55;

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

  input wire cres_step;
  input wire cres_done;
  input wire cres_to_dec;
  input wire [CRES_INT_W-1:0] cres_bcd;
  input wire [CRES_ACC_W-1:0] cres_acc;
  input wire [CRES_MAG_W-1:0] cres_mag;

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

  // ===========================================================================
  // Expected residue, every cycle the converter holds data
  // ===========================================================================
  // BCD to binary keeps acc + digits still to come equal to the source, as
  // 10^4 is 1 modulo 3. Binary to BCD after s steps holds the top bits of
  // the magnitude as BCD and the rest in mag, moved up by 11s bits, and
  // 2^11 is -1 modulo 3, so mag - bcd is (-1)^s times the source.
  function [1:0] mod3_sub;
    input [1:0] a;
    input [1:0] b;
    reg [2:0] diff;
    begin
      diff = {1'b0, a} + 3'd3 - {1'b0, b};
      mod3_sub = (diff >= 3'd3) ? diff[1:0] - 2'd3 : diff[1:0];
    end
  endfunction

  reg [1:0] cres_expect;
  reg cres_active;
  reg cres_tail;

  wire cres_live = (cres_active & (cres_step | cres_done)) | cres_tail;

  always @(posedge clk) begin
    if (cres_start_e2) begin
      cres_expect <= cres_to_dec_e2 ? cres_mag_mod3 : cres_digits_mod3;
    end else if (cres_active & cres_step & cres_to_dec) begin
      cres_expect <= mod3_sub(2'd0, cres_expect);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cres_active <= 1'b0;
    end else if (iss_flush | cres_done) begin
      cres_active <= 1'b0;
    end else if (cres_start_e2) begin
      cres_active <= 1'b1;
    end
  end

  // The flops still hold the conversion in the cycle after done, because
  // the next conversion loads them at the end of its E2, so they are read
  // once more then, as before.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cres_tail <= 1'b0;
    end else begin
      cres_tail <= cres_done & cres_active & ~iss_flush;
    end
  end

  // ===========================================================================
  // Stage 1: converter residue
  // ===========================================================================
  // Checking each cycle, and not only the finished result, is needed
  // because a flip can be carried out of the top of bcd or acc by the
  // later steps, or wrap a digit in the add of 3, and both can cancel it
  // modulo 3.
  wire [1:0] cres_bcd_mod3;
  wire [1:0] cres_acc_mod3;
  wire [1:0] cres_held_mod3;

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

  rdq_res #(
      .WIDTH (CRES_MAG_W),
      .SIGNED(0)
  ) u_held (
      .res_dec  (1'b0),
      .res_value(cres_mag),
      .res_out  (),
      .res_mod3 (cres_held_mod3)
  );

  reg [1:0] cres_result_s2;
  reg [1:0] cres_source_s2;
  reg cres_first_s2;
  reg cres_first;
  reg cres_s2_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cres_first <= 1'b0;
    end else begin
      cres_first <= cres_start_e2;
    end
  end

  always @(posedge clk) begin
    if (cres_live) begin
      cres_result_s2 <= cres_to_dec ? mod3_sub(cres_held_mod3, cres_bcd_mod3) :
          mod3_sub(cres_acc_mod3, mod3_sub(2'd0, cres_bcd_mod3));
      cres_source_s2 <= cres_expect;
      cres_first_s2  <= cres_first;
    end
  end

  // ===========================================================================
  // Stage 2: compare, gathered until the report
  // ===========================================================================
  // The first compare of a conversion overwrites, so the result of the
  // conversion before it stays until its report.
  reg cres_s2_last;
  reg cres_bad;

  wire cres_bad_now = (cres_result_s2 != cres_source_s2) | (cres_bad & ~cres_first_s2);

  always @(posedge clk) begin
    if (cres_s2_live) begin
      cres_bad <= cres_bad_now;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cres_s2_live <= 1'b0;
      cres_s2_last <= 1'b0;
      cres_fail_e6 <= 1'b0;
    end else if (iss_flush) begin
      cres_s2_live <= 1'b0;
      cres_s2_last <= 1'b0;
      cres_fail_e6 <= 1'b0;
    end else begin
      cres_s2_live <= cres_live;
      cres_s2_last <= cres_tail;
      cres_fail_e6 <= cres_s2_last & cres_bad_now;
    end
  end

endmodule
