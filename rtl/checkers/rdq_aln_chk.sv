// ============================================================================
// rdq_aln_chk.sv : exponent field ranges at the align unit E2
// ============================================================================

module rdq_aln_chk (
    clk,
    rst_n,
    valid_e2,
    opcode_e2,
    format_e2,
    op0_class_e2,
    op0_exp_e2,
    op1_class_e2,
    op1_exp_e2
);

  `include "rdq_defs.vh"

  localparam integer CHK_CLS_W = 3;

  // Largest field plus one that the E2 sums take exactly
  localparam [RDQ_EXP_W-1:0] CHK_DEC_LIMIT = 16'h4000;
  localparam [RDQ_EXP_W-1:0] CHK_BIN_LIMIT = 16'h8000;

  input logic clk;
  input logic rst_n;
  input logic valid_e2;
  input logic [RDQ_OPC_W-1:0] opcode_e2;
  input logic [RDQ_FMT_W-1:0] format_e2;
  input logic [CHK_CLS_W-1:0] op0_class_e2;
  input logic [RDQ_EXP_W-1:0] op0_exp_e2;
  input logic [CHK_CLS_W-1:0] op1_class_e2;
  input logic [RDQ_EXP_W-1:0] op1_exp_e2;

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
  // Operand kinds
  // --------------------------------------------------------------------------
  // Sign operations, moves, memory and control operations pass raw
  // register bits around the datapath, and those may still be unknown.
  // Only the two-operand operations read the field of operand 1.
  wire chk_float_e2 = (opcode_e2 <= RDQ_OP_CLASS) || (opcode_e2 == RDQ_OP_CVTW) ||
      (opcode_e2 == RDQ_OP_CVTN) || (opcode_e2 == RDQ_OP_CVTFS) || (opcode_e2 == RDQ_OP_CVTFU);
  wire chk_pair_e2 = (opcode_e2 <= RDQ_OP_SAMEQ);
  wire chk_bin_e2 = (format_e2 == RDQ_FMT_B64) || (format_e2 == RDQ_FMT_B128);
  wire chk_fin0_e2 = chk_float_e2 && ((op0_class_e2 == RDQ_CL_ZERO) ||
      (op0_class_e2 == RDQ_CL_SUB) || (op0_class_e2 == RDQ_CL_NORM));
  wire chk_fin1_e2 = chk_pair_e2 && ((op1_class_e2 == RDQ_CL_ZERO) ||
      (op1_class_e2 == RDQ_CL_SUB) || (op1_class_e2 == RDQ_CL_NORM));

  // --------------------------------------------------------------------------
  // Exponent fields
  // --------------------------------------------------------------------------
  // The E2 target, floor and shift sums are formed from the fields in 16
  // bits and read their sign bits, which stay exact only within these
  // ranges. NaN and infinity operands leave by the special path.
  a_op0_dec_field :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      valid_e2 && !chk_bin_e2 && chk_fin0_e2 |-> op0_exp_e2 < CHK_DEC_LIMIT);

  a_op1_dec_field :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      valid_e2 && !chk_bin_e2 && chk_fin1_e2 |-> op1_exp_e2 < CHK_DEC_LIMIT);

  a_op0_bin_field :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      valid_e2 && chk_bin_e2 && chk_fin0_e2 |-> op0_exp_e2 < CHK_BIN_LIMIT);

  a_op1_bin_field :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      valid_e2 && chk_bin_e2 && chk_fin1_e2 |-> op1_exp_e2 < CHK_BIN_LIMIT);

endmodule

bind rdq_aln rdq_aln_chk u_aln_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_e2    (iss_valid_e2),
    .opcode_e2   (iss_opcode_e2),
    .format_e2   (iss_format_e2),
    .op0_class_e2(op0_class_e2),
    .op0_exp_e2  (op0_exp_e2),
    .op1_class_e2(op1_class_e2),
    .op1_exp_e2  (op1_exp_e2)
);
