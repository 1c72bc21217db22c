// ============================================================================
// rdq_add_chk.sv : adder residue check stays quiet
// ============================================================================

module rdq_add_chk (
    clk,
    rst_n,
    judged_e7,
    add_chk_e8
);

  input logic clk;
  input logic rst_n;
  input logic judged_e7;
  input logic add_chk_e8;

  // --------------------------------------------------------------------------
  // First reset
  // --------------------------------------------------------------------------
  // Two-state runs start every flop at a random value, so nothing is judged
  // before the first clock edge that samples rst_n low.
  logic chk_reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) chk_reset_seen <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // No false alarm
  // --------------------------------------------------------------------------
  // Fault runs force adder flops on purpose and leave this assertion out.
`ifndef RDQ_FAULT_RUN
  a_add_chk_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !add_chk_e8);
`endif

  c_add_judged :
  cover property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) judged_e7);

endmodule
