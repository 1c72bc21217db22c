// ============================================================================
// rdq_bmul_xcres.v : modulo 3 check of the radix conversion converters
// ============================================================================
module rdq_bmul_xcres (
    clk,
    rst_n,
    iss_flush,
    xcres_d2b_start,
    xcres_coef_e2,
    xcres_d2b_norm,
    xcres_d2b_value,
    xcres_b2d_start,
    xcres_y,
    xcres_strip,
    xcres_bcd,
    xcres_done,
    xcres_fail_e6
);
  `include "rdq_defs.vh"
  `include "rdq_xcv.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer XCRES_VAL_W = 113;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire iss_flush;

  input wire xcres_d2b_start;
  input wire [RDQ_COEF_W-1:0] xcres_coef_e2;
  input wire xcres_d2b_norm;
  input wire [XCRES_VAL_W-1:0] xcres_d2b_value;

  input wire xcres_b2d_start;
  input wire [RDQ_XCV_INT_W-1:0] xcres_y;
  input wire xcres_strip;
  input wire [RDQ_WIN_W-1:0] xcres_bcd;

  input wire xcres_done;

  output reg xcres_fail_e6;

  // ===========================================================================
  // Sources, captured when their converter starts
  // ===========================================================================
  wire [1:0] xcres_coef_mod3;
  wire [1:0] xcres_y_mod3;

  rdq_res #(
      .WIDTH (RDQ_COEF_W),
      .SIGNED(0)
  ) u_coef (
      .res_dec  (1'b1),
      .res_value(xcres_coef_e2),
      .res_out  (),
      .res_mod3 (xcres_coef_mod3)
  );

  rdq_res #(
      .WIDTH (RDQ_XCV_INT_W),
      .SIGNED(0)
  ) u_y (
      .res_dec  (1'b0),
      .res_value(xcres_y),
      .res_out  (),
      .res_mod3 (xcres_y_mod3)
  );

  reg [1:0] xcres_source;

  always @(posedge clk) begin
    if (xcres_d2b_start) begin
      xcres_source <= xcres_coef_mod3;
    end else if (xcres_b2d_start) begin
      xcres_source <= xcres_y_mod3;
    end
  end

  // ===========================================================================
  // Results, when their converter has finished
  // ===========================================================================
  // The coefficient's integer is complete in the normalize cycle, the BCD
  // of y in the strip cycle. Both stay in their flops until the next
  // conversion.
  wire [1:0] xcres_value_mod3;
  wire [1:0] xcres_bcd_mod3;

  rdq_res #(
      .WIDTH (XCRES_VAL_W),
      .SIGNED(0)
  ) u_value (
      .res_dec  (1'b0),
      .res_value(xcres_d2b_value),
      .res_out  (),
      .res_mod3 (xcres_value_mod3)
  );

  rdq_res #(
      .WIDTH (RDQ_WIN_W),
      .SIGNED(0)
  ) u_bcd (
      .res_dec  (1'b1),
      .res_value(xcres_bcd),
      .res_out  (),
      .res_mod3 (xcres_bcd_mod3)
  );

  reg [1:0] xcres_result;
  reg xcres_s1_live;

  always @(posedge clk) begin
    if (xcres_d2b_norm) begin
      xcres_result <= xcres_value_mod3;
    end else if (xcres_strip) begin
      xcres_result <= xcres_bcd_mod3;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xcres_s1_live <= 1'b0;
    end else begin
      xcres_s1_live <= (xcres_d2b_norm | xcres_strip) & ~iss_flush;
    end
  end

  // ===========================================================================
  // Compare, held until the hand-over
  // ===========================================================================
  reg xcres_bad;

  always @(posedge clk) begin
    if (xcres_s1_live) begin
      xcres_bad <= xcres_result != xcres_source;
    end
  end

  reg [1:0] xcres_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xcres_wait    <= 2'b00;
      xcres_fail_e6 <= 1'b0;
    end else if (iss_flush) begin
      xcres_wait    <= 2'b00;
      xcres_fail_e6 <= 1'b0;
    end else begin
      xcres_wait    <= {xcres_wait[0], xcres_done};
      xcres_fail_e6 <= xcres_wait[1] & xcres_bad;
    end
  end

endmodule
