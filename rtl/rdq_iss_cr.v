// ============================================================================
// rdq_iss_cr.v : control register, enables, sticky flags, rounding
// ============================================================================

module rdq_iss_cr (
    clk,
    rst_n,
    cr_sticky,
    cr_sticky_flags,
    cr_write,
    cr_write_value,
    cr_value,
    cr_enables,
    cr_rm
);

  `include "rdq_defs.vh"

  input wire clk;
  input wire rst_n;

  // Commit side
  input wire cr_sticky;
  input wire [RDQ_FLAG_W-1:0] cr_sticky_flags;
  input wire cr_write;
  // Bits outside the fields are ignored on a write.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDQ_HOST_W-1:0] cr_write_value;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register value
  output wire [RDQ_HOST_W-1:0] cr_value;
  output wire [RDQ_FLAG_W-1:0] cr_enables;
  output wire [RDQ_RM_W-1:0] cr_rm;

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------
  reg [RDQ_FLAG_W-1:0] cr_enables_q;
  reg [RDQ_FLAG_W-1:0] cr_flags_q;
  reg [  RDQ_RM_W-1:0] cr_rm_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_enables_q <= {RDQ_FLAG_W{1'b0}};
      cr_flags_q   <= {RDQ_FLAG_W{1'b0}};
      cr_rm_q      <= RDQ_RM_RNE;
    end else if (cr_write) begin
      cr_enables_q <= cr_write_value[RDQ_CR_EN_HI:RDQ_CR_EN_LO];
      cr_flags_q   <= cr_write_value[RDQ_CR_FL_HI:RDQ_CR_FL_LO];
      cr_rm_q      <= cr_write_value[RDQ_CR_RM_HI:RDQ_CR_RM_LO];
    end else if (cr_sticky) begin
      cr_flags_q <= cr_flags_q | cr_sticky_flags;
    end
  end

  // --------------------------------------------------------------------------
  // Read value
  // --------------------------------------------------------------------------
  reg [RDQ_HOST_W-1:0] cr_value_packed;

  always @(*) begin
    cr_value_packed                            = {RDQ_HOST_W{1'b0}};
    cr_value_packed[RDQ_CR_EN_HI:RDQ_CR_EN_LO] = cr_enables_q;
    cr_value_packed[RDQ_CR_FL_HI:RDQ_CR_FL_LO] = cr_flags_q;
    cr_value_packed[RDQ_CR_RM_HI:RDQ_CR_RM_LO] = cr_rm_q;
  end

  assign cr_value   = cr_value_packed;
  assign cr_enables = cr_enables_q;
  assign cr_rm      = cr_rm_q;

endmodule
