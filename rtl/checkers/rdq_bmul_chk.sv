// ============================================================================
// rdq_bmul_chk.sv : normalized significands at the binary multiplier
// ============================================================================

module rdq_bmul_chk (
    clk,
    rst_n,
    start_e2,
    op0_class_e2,
    op0_sig_e2,
    op1_class_e2,
    op1_sig_e2
);

  `include "rdq_defs.vh"

  localparam integer CHK_CLS_W = 3;

  input logic clk;
  input logic rst_n;
  input logic start_e2;
  input logic [CHK_CLS_W-1:0] op0_class_e2;
  input logic [RDQ_BSIG_W-1:0] op0_sig_e2;
  input logic [CHK_CLS_W-1:0] op1_class_e2;
  input logic [RDQ_BSIG_W-1:0] op1_sig_e2;

  // --------------------------------------------------------------------------
  // Product operands
  // --------------------------------------------------------------------------
  // The sticky bit of a folded tiny product is a constant 1, which is only
  // right when both significands have their top bit set.
  wire chk_live0_e2 = (op0_class_e2 == RDQ_CL_SUB) || (op0_class_e2 == RDQ_CL_NORM);
  wire chk_live1_e2 = (op1_class_e2 == RDQ_CL_SUB) || (op1_class_e2 == RDQ_CL_NORM);

  a_op0_normalized :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_e2 && chk_live0_e2 |-> op0_sig_e2[RDQ_BSIG_W-1]);

  a_op1_normalized :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_e2 && chk_live1_e2 |-> op1_sig_e2[RDQ_BSIG_W-1]);

endmodule

// Only binary multiplies and FMAs load the array from the normalized
// significands; decimal conversions take their own path.
bind rdq_bmul rdq_bmul_chk u_bmul_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start_e2    (bmul_start_e2 && !bmul_cvt_e2),
    .op0_class_e2(unp0_class_e2),
    .op0_sig_e2  (unp0_nsig_e2),
    .op1_class_e2(unp1_class_e2),
    .op1_sig_e2  (unp1_nsig_e2)
);
