// ============================================================================
// rdq_bdiv_chk.sv : assertions on the binary divider hand-over
// ============================================================================

module rdq_bdiv_chk (
    clk,
    rst_n,
    bdiv_start_e2,
    bdiv_busy,
    iss_div_cancel,
    bdiv_valid_e4,
    bdiv_bundle_e4,
    bdiv_chk_e6
);

  `include "rdq_defs.vh"

  // Cycles from the E2 start to the registered result, RDQ_K_BDIV - 2
  localparam integer CHK_SPAN = RDQ_K_BDIV - 2;
  localparam integer CHK_BUNDLE_W = RDQ_WIN_W + 1 + 1 + RDQ_EXP_W + 1 + 3 + 1 + RDQ_FLAG_W;

  input logic clk;
  input logic rst_n;
  input logic bdiv_start_e2;
  input logic bdiv_busy;
  input logic iss_div_cancel;
  input logic bdiv_valid_e4;
  input logic [CHK_BUNDLE_W-1:0] bdiv_bundle_e4;
  input logic bdiv_chk_e6;

  // --------------------------------------------------------------------------
  // First reset
  // --------------------------------------------------------------------------
  // Two-state runs start every flop and input at a random value. Nothing is
  // judged before the first clock edge that samples rst_n low, and no $past
  // reaches back before it. The declared start value of the flag is kept by
  // the random start, because initialized variables are not randomized.
  logic chk_reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) chk_reset_seen <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Fixed latency
  // --------------------------------------------------------------------------
  a_result_due :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      bdiv_start_e2 ##1 (!iss_div_cancel) [* (CHK_SPAN - 1)] |=> bdiv_valid_e4);

  a_result_started :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      bdiv_valid_e4 |-> $past(chk_reset_seen && bdiv_start_e2, CHK_SPAN));

  // Issue starts a divide only once the previous one has left or was cancelled
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      bdiv_start_e2 |-> !bdiv_busy);

  a_result_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      bdiv_valid_e4 |=> !bdiv_valid_e4);

  // --------------------------------------------------------------------------
  // Idle bundle
  // --------------------------------------------------------------------------
  // The divide engine ORs this bundle with the decimal one. The data flops
  // have no reset and are first cleared by the clock edge that ends reset.
  a_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !$past(rst_n) || bdiv_valid_e4 || (bdiv_bundle_e4 == '0));

  // --------------------------------------------------------------------------
  // Residue check
  // --------------------------------------------------------------------------
  // A report comes only in E6, two cycles after the hand-over
  a_chk_known :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !$isunknown(bdiv_chk_e6));

  a_chk_in_e6 :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      bdiv_chk_e6 |-> $past(bdiv_valid_e4, 2));

  // Every residue relation is exact, so a fault-free run never fails one
`ifndef RDQ_FAULT_RUN
  a_chk_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !bdiv_chk_e6);
`endif

endmodule

bind rdq_bdiv rdq_bdiv_chk u_bdiv_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .bdiv_start_e2 (bdiv_start_e2),
    .bdiv_busy     (bdiv_busy),
    .iss_div_cancel(iss_div_cancel),
    .bdiv_valid_e4 (bdiv_valid_e4),
    .bdiv_bundle_e4({
      bdiv_sum_e4,
      bdiv_sticky_e4,
      bdiv_sign_e4,
      bdiv_exp_e4,
      bdiv_spec_e4,
      bdiv_spec_class_e4,
      bdiv_spec_sign_e4,
      bdiv_spec_flags_e4
    }),
    .bdiv_chk_e6   (bdiv_chk_e6)
);

