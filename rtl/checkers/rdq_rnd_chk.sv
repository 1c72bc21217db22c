// ============================================================================
// rdq_rnd_chk.sv : round position and field ranges at the rounder
// ============================================================================

module rdq_rnd_chk (
    clk,
    rst_n,
    valid_e6,
    opcode_e6,
    format_e6,
    spec_e6,
    rpos_e6,
    valid_e7,
    opcode_e7,
    format_e7,
    spec_e7,
    spec_class_e7,
    brint_e7,
    spec_exp_e7,
    valid_e8,
    opcode_e8,
    class_e8,
    sign_e8,
    coef_e8,
    data_e8
);

  `include "rdq_defs.vh"

  localparam integer CHK_CLS_W = 3;
  localparam integer CHK_POS_W = 8;

  // Limits taken exactly by the restructured E6 and E7 logic
  localparam [CHK_POS_W-1:0] CHK_DEC_POS_LIMIT = 8'd64;
  localparam [RDQ_EXP_W-1:0] CHK_DEC_LIMIT = 16'h4000;
  localparam [RDQ_EXP_W-1:0] CHK_BIN_LIMIT = 16'h8000;

  // Positive quiet NaNs with payload 0, as packed for each destination
  localparam [RDQ_DATA_W-1:0] CHK_D32_QNAN = 128'h7c00_0000;
  localparam [RDQ_DATA_W-1:0] CHK_D64_QNAN = 128'h7c00_0000_0000_0000;
  localparam [RDQ_DATA_W-1:0] CHK_D128_QNAN = {8'h7c, 120'd0};
  localparam [RDQ_DATA_W-1:0] CHK_B64_QNAN = 128'h7ff8_0000_0000_0000;
  localparam [RDQ_DATA_W-1:0] CHK_B128_QNAN = {16'h7fff, 1'b1, 111'd0};

  input logic clk;
  input logic rst_n;
  input logic valid_e6;
  input logic [RDQ_OPC_W-1:0] opcode_e6;
  input logic [RDQ_FMT_W-1:0] format_e6;
  input logic spec_e6;
  input logic [CHK_POS_W-1:0] rpos_e6;
  input logic valid_e7;
  input logic [RDQ_OPC_W-1:0] opcode_e7;
  input logic [RDQ_FMT_W-1:0] format_e7;
  input logic spec_e7;
  input logic [CHK_CLS_W-1:0] spec_class_e7;
  input logic brint_e7;
  input logic [RDQ_EXP_W-1:0] spec_exp_e7;
  input logic valid_e8;
  input logic [RDQ_OPC_W-1:0] opcode_e8;
  input logic [CHK_CLS_W-1:0] class_e8;
  input logic sign_e8;
  input logic [RDQ_COEF_W-1:0] coef_e8;
  input logic [RDQ_DATA_W-1:0] data_e8;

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
  // Result kinds
  // --------------------------------------------------------------------------
  // Operations whose result leaves through the rounder. Sign operations,
  // moves, memory, control and host results carry no rounded value, and
  // the sign operations reach E6 with a round position of 64 or more.
  function automatic logic chk_rounded(input logic [RDQ_OPC_W-1:0] opcode);
    case (opcode)
      RDQ_OP_ADD, RDQ_OP_SUB, RDQ_OP_MIN, RDQ_OP_MAX, RDQ_OP_QUANT, RDQ_OP_RINT, RDQ_OP_RINTX,
      RDQ_OP_SCALEB, RDQ_OP_LOGB, RDQ_OP_MUL, RDQ_OP_FMA, RDQ_OP_DIV, RDQ_OP_SQRT, RDQ_OP_CVTW,
      RDQ_OP_CVTN, RDQ_OP_CVTSF, RDQ_OP_CVTUF, RDQ_OP_CVTD32, RDQ_OP_CVTD64, RDQ_OP_CVTD128,
      RDQ_OP_CVTB64, RDQ_OP_CVTB128:
      chk_rounded = 1'b1;
      default: chk_rounded = 1'b0;
    endcase
  endfunction

  // Conversions between the radixes name their result radix in the opcode
  function automatic logic chk_to_dec(input logic [RDQ_OPC_W-1:0] opcode);
    chk_to_dec = (opcode == RDQ_OP_CVTD32) || (opcode == RDQ_OP_CVTD64) ||
        (opcode == RDQ_OP_CVTD128);
  endfunction

  function automatic logic chk_to_bin(input logic [RDQ_OPC_W-1:0] opcode);
    chk_to_bin = (opcode == RDQ_OP_CVTB64) || (opcode == RDQ_OP_CVTB128);
  endfunction

  wire chk_int_e6 = (opcode_e6 == RDQ_OP_CVTFS) || (opcode_e6 == RDQ_OP_CVTFU);
  wire chk_dec_e6 = chk_rounded(opcode_e6) && !chk_int_e6 && (chk_to_dec(opcode_e6) ||
      (!chk_to_bin(opcode_e6) && ((format_e6 == RDQ_FMT_D64) || (format_e6 == RDQ_FMT_D128))));

  wire chk_int_e7 = (opcode_e7 == RDQ_OP_CVTFS) || (opcode_e7 == RDQ_OP_CVTFU);
  wire chk_bin_e7 = chk_to_bin(opcode_e7) ||
      (!chk_to_dec(opcode_e7) && ((format_e7 == RDQ_FMT_B64) || (format_e7 == RDQ_FMT_B128)));
  wire chk_fin_e7 = (spec_class_e7 == RDQ_CL_ZERO) || (spec_class_e7 == RDQ_CL_NORM);
  wire chk_live_e7 = valid_e7 && chk_rounded(opcode_e7);
  wire chk_pass_e7 = chk_live_e7 && spec_e7 && chk_fin_e7 && !chk_int_e7;

  // --------------------------------------------------------------------------
  // E6 round position
  // --------------------------------------------------------------------------
  // The coefficient shifter takes the low six bits of a decimal position,
  // while the tininess and carry masks decode all eight.
  a_dec_rpos :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      valid_e6 && !spec_e6 && chk_dec_e6 |-> rpos_e6 < CHK_DEC_POS_LIMIT);

  // --------------------------------------------------------------------------
  // E7 exponent fields
  // --------------------------------------------------------------------------
  // A finite operand passed through, and a binary round to integral, carry
  // their exponent field in the preferred exponent.
  a_pass_dec_field :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_pass_e7 && !chk_bin_e7 |-> spec_exp_e7 < CHK_DEC_LIMIT);

  a_pass_bin_field :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_pass_e7 && chk_bin_e7 |-> spec_exp_e7 < CHK_BIN_LIMIT);

  a_rint_bin_field :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_live_e7 && !spec_e7 && brint_e7 |-> spec_exp_e7 < CHK_BIN_LIMIT);

  // --------------------------------------------------------------------------
  // Radix conversion NaN results
  // --------------------------------------------------------------------------
  // A conversion's NaN result is quiet, with sign 0 and payload 0, from the
  // multiplier's hand-over to the packed word.
  function automatic logic [RDQ_DATA_W-1:0] chk_xcv_qnan(input logic [RDQ_OPC_W-1:0] opcode);
    case (opcode)
      RDQ_OP_CVTD32: chk_xcv_qnan = CHK_D32_QNAN;
      RDQ_OP_CVTD64: chk_xcv_qnan = CHK_D64_QNAN;
      RDQ_OP_CVTD128: chk_xcv_qnan = CHK_D128_QNAN;
      RDQ_OP_CVTB64: chk_xcv_qnan = CHK_B64_QNAN;
      default: chk_xcv_qnan = CHK_B128_QNAN;
    endcase
  endfunction

  wire chk_xcv_nan_e8 = valid_e8 && (chk_to_dec(opcode_e8) || chk_to_bin(opcode_e8)) &&
      (class_e8 == RDQ_CL_QNAN || class_e8 == RDQ_CL_SNAN);

  a_xcv_nan_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_xcv_nan_e8 |-> class_e8 == RDQ_CL_QNAN && !sign_e8 && coef_e8 == '0);

  a_xcv_nan_word :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_xcv_nan_e8 |-> data_e8 == chk_xcv_qnan(opcode_e8));

endmodule

// The rounder has no valid of its own, so the checker is placed at the top,
// where the stage valids are.
bind rdq_top rdq_rnd_chk u_rnd_chk (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .valid_e6     (iss_valid_e6),
    .opcode_e6    (iss_opcode_e6),
    .format_e6    (iss_format_e6),
    .spec_e6      (add_spec_e6),
    .rpos_e6      (add_rpos_e6),
    .valid_e7     (iss_valid_e7),
    .opcode_e7    (iss_opcode_e7),
    .format_e7    (iss_format_e7),
    .spec_e7      (u_rnd.rnd_spec_e7),
    .spec_class_e7(u_rnd.rnd_spec_class_e7),
    .brint_e7     (u_rnd.rnd_brint_e7),
    .spec_exp_e7  (u_rnd.rnd_spec_exp_e7),
    .valid_e8     (iss_valid_e8),
    .opcode_e8    (iss_opcode_e8),
    .class_e8     (rnd_class_e8),
    .sign_e8      (rnd_sign_e8),
    .coef_e8      (rnd_coef_e8),
    .data_e8      (pak_data_e8)
);
