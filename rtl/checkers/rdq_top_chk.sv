// ============================================================================
// rdq_top_chk.sv : assertions on the memory port and E4
// ============================================================================

module rdq_top_chk (
    clk,
    rst_n,
    mreq_valid,
    mreq_ready,
    mreq_fields,
    mul_valid_e4,
    iss_valid_e4,
    iss_engine_e4,
    iss_opcode_e4,
    engine_valids
);

  `include "rdq_defs.vh"

  localparam integer CHK_MREQ_W = 1 + RDQ_MSIZE_W + RDQ_ADDR_W + RDQ_MTAG_W + RDQ_DATA_W;

  input logic clk;
  input logic rst_n;
  input logic mreq_valid;
  input logic mreq_ready;
  input logic [CHK_MREQ_W-1:0] mreq_fields;
  input logic mul_valid_e4;
  input logic iss_valid_e4;
  input logic iss_engine_e4;
  input logic [RDQ_OPC_W-1:0] iss_opcode_e4;
  input logic [2:0] engine_valids;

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
  // Memory request
  // --------------------------------------------------------------------------
  // Two injected faults in one word of both held copies of a store's data
  // can change the offered data, so fault runs hold the other fields only.
`ifndef RDQ_FAULT_RUN
  localparam integer CHK_MREQ_HELD_LO = 0;
`else
  localparam integer CHK_MREQ_HELD_LO = RDQ_DATA_W;
`endif

  a_mreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !$past(
      rst_n
  ) || !$past(
      mreq_valid && !mreq_ready
  ) || (mreq_valid && mreq_fields[CHK_MREQ_W-1:CHK_MREQ_HELD_LO] == $past(
      mreq_fields[CHK_MREQ_W-1:CHK_MREQ_HELD_LO]
  )));

  a_mreq_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      $past(rst_n) || !mreq_valid);

  // --------------------------------------------------------------------------
  // E4
  // --------------------------------------------------------------------------
  // An engine result takes E4 exactly in the cycle that issue reserved for
  // it, and never beside a pipeline operation or another engine result.
  a_e4_single :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      $countones(engine_valids) <= 1);

  a_e4_arrival :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      mul_valid_e4 == iss_engine_e4);

  a_e4_control :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !mul_valid_e4 || iss_valid_e4);

  // A radix conversion reaches E4 from the binary multiplier.
  wire chk_xcv_e4 = iss_opcode_e4 == RDQ_OP_CVTD32 || iss_opcode_e4 == RDQ_OP_CVTD64 ||
      iss_opcode_e4 == RDQ_OP_CVTD128 || iss_opcode_e4 == RDQ_OP_CVTB64 ||
      iss_opcode_e4 == RDQ_OP_CVTB128;

  a_e4_xcv_bmul :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(iss_engine_e4 && chk_xcv_e4) || engine_valids == 3'b100);

  // A decimal FMA reaches E4 from the decimal multiplier and a decimal
  // square root from the divide engine. The E4 format is reached upward
  // through rdq_top.
  wire chk_dec_e4 = rdq_top.iss_format_e4 == RDQ_FMT_D64 || rdq_top.iss_format_e4 == RDQ_FMT_D128;

  a_e4_dfma_dmul :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(iss_engine_e4 && chk_dec_e4 && iss_opcode_e4 == RDQ_OP_FMA) || engine_valids == 3'b010);

  a_e4_dsqrt_div :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(iss_engine_e4 && chk_dec_e4 && iss_opcode_e4 == RDQ_OP_SQRT) || engine_valids == 3'b001);

endmodule
