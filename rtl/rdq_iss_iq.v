// ============================================================================
// rdq_iss_iq.v : two-entry issue queue and issue_ready
// ============================================================================

module rdq_iss_iq (
    clk,
    rst_n,
    issue_valid,
    issue_ready,
    issue_opcode,
    issue_format,
    issue_rm,
    issue_src0,
    issue_src1,
    issue_src2,
    issue_dst,
    issue_tag,
    issue_host,
    iq_pop,
    iq_flush,
    iq_hold,
    iq_valid,
    iq_opcode,
    iq_format,
    iq_rm,
    iq_src0,
    iq_src1,
    iq_src2,
    iq_dst,
    iq_tag,
    iq_host,
    iq_host_par
);

  `include "rdq_defs.vh"

  localparam integer IQ_CNT_W = 2;

  // Entry layout
  localparam integer IQ_HPAR_LO = 0;
  localparam integer IQ_HOST_LO = IQ_HPAR_LO + 2;
  localparam integer IQ_TAG_LO = IQ_HOST_LO + RDQ_HOST_W;
  localparam integer IQ_DST_LO = IQ_TAG_LO + RDQ_TAG_W;
  localparam integer IQ_SRC2_LO = IQ_DST_LO + RDQ_REG_W;
  localparam integer IQ_SRC1_LO = IQ_SRC2_LO + RDQ_REG_W;
  localparam integer IQ_SRC0_LO = IQ_SRC1_LO + RDQ_REG_W;
  localparam integer IQ_RM_LO = IQ_SRC0_LO + RDQ_REG_W;
  localparam integer IQ_FMT_LO = IQ_RM_LO + RDQ_RM_W;
  localparam integer IQ_OPC_LO = IQ_FMT_LO + RDQ_FMT_W;
  localparam integer IQ_W = IQ_OPC_LO + RDQ_OPC_W;

  input wire clk;
  input wire rst_n;

  // Issue port
  input wire issue_valid;
  output reg issue_ready;
  input wire [RDQ_OPC_W-1:0] issue_opcode;
  input wire [RDQ_FMT_W-1:0] issue_format;
  input wire [RDQ_RM_W-1:0] issue_rm;
  input wire [RDQ_REG_W-1:0] issue_src0;
  input wire [RDQ_REG_W-1:0] issue_src1;
  input wire [RDQ_REG_W-1:0] issue_src2;
  input wire [RDQ_REG_W-1:0] issue_dst;
  input wire [RDQ_TAG_W-1:0] issue_tag;
  input wire [RDQ_HOST_W-1:0] issue_host;

  // Control
  input wire iq_pop;
  input wire iq_flush;
  input wire iq_hold;

  // Head entry
  output wire iq_valid;
  output wire [RDQ_OPC_W-1:0] iq_opcode;
  output wire [RDQ_FMT_W-1:0] iq_format;
  output wire [RDQ_RM_W-1:0] iq_rm;
  output wire [RDQ_REG_W-1:0] iq_src0;
  output wire [RDQ_REG_W-1:0] iq_src1;
  output wire [RDQ_REG_W-1:0] iq_src2;
  output wire [RDQ_REG_W-1:0] iq_dst;
  output wire [RDQ_TAG_W-1:0] iq_tag;
  output wire [RDQ_HOST_W-1:0] iq_host;
  output wire [1:0] iq_host_par;

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------
  reg [IQ_CNT_W-1:0] iq_count_q;
  reg [IQ_CNT_W-1:0] iq_count_next;
  reg [IQ_W-1:0] iq_head_q;
  reg [IQ_W-1:0] iq_second_q;

  wire iq_push = issue_valid && issue_ready;

  // The host half of MVHL and MVHH becomes a register value, so its word
  // parity is formed here, where the data enters the unit, and travels with
  // it to E8.
  wire [1:0] iq_in_host_par = {
    ^issue_host[2*RDQ_WORD_W-1:RDQ_WORD_W], ^issue_host[RDQ_WORD_W-1:0]
  };

  wire [IQ_W-1:0] iq_in = {
    issue_opcode,
    issue_format,
    issue_rm,
    issue_src0,
    issue_src1,
    issue_src2,
    issue_dst,
    issue_tag,
    issue_host,
    iq_in_host_par
  };

  always @(*) begin
    iq_count_next = iq_count_q;
    if (iq_flush) begin
      iq_count_next = {IQ_CNT_W{1'b0}};
    end else if (iq_push && !iq_pop) begin
      iq_count_next = iq_count_q + 1'b1;
    end else if (iq_pop && !iq_push) begin
      iq_count_next = iq_count_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_count_q <= {IQ_CNT_W{1'b0}};
    end else begin
      iq_count_q <= iq_count_next;
    end
  end

  // Head and second entry
  wire iq_head_load = iq_push && ((iq_count_q == 2'd0) || (iq_count_q == 2'd1 && iq_pop));
  wire iq_head_shift = iq_pop && (iq_count_q == 2'd2);
  wire iq_second_load = iq_push && (iq_count_q != 2'd0) && !(iq_count_q == 2'd1 && iq_pop);

  always @(posedge clk) begin
    if (iq_head_shift || iq_head_load) begin
      iq_head_q <= iq_head_shift ? iq_second_q : iq_in;
    end
    if (iq_second_load) begin
      iq_second_q <= iq_in;
    end
  end

  // --------------------------------------------------------------------------
  // Ready
  // --------------------------------------------------------------------------
  // A flop, so it stays low through the first cycle after reset release.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_ready <= 1'b0;
    end else begin
      issue_ready <= !iq_hold && (iq_count_next != RDQ_IQ_DEPTH[IQ_CNT_W-1:0]);
    end
  end

  // --------------------------------------------------------------------------
  // Head fields
  // --------------------------------------------------------------------------
  assign iq_valid    = (iq_count_q != 2'd0);
  assign iq_opcode   = iq_head_q[IQ_OPC_LO+:RDQ_OPC_W];
  assign iq_format   = iq_head_q[IQ_FMT_LO+:RDQ_FMT_W];
  assign iq_rm       = iq_head_q[IQ_RM_LO+:RDQ_RM_W];
  assign iq_src0     = iq_head_q[IQ_SRC0_LO+:RDQ_REG_W];
  assign iq_src1     = iq_head_q[IQ_SRC1_LO+:RDQ_REG_W];
  assign iq_src2     = iq_head_q[IQ_SRC2_LO+:RDQ_REG_W];
  assign iq_dst      = iq_head_q[IQ_DST_LO+:RDQ_REG_W];
  assign iq_tag      = iq_head_q[IQ_TAG_LO+:RDQ_TAG_W];
  assign iq_host     = iq_head_q[IQ_HOST_LO+:RDQ_HOST_W];
  assign iq_host_par = iq_head_q[IQ_HPAR_LO+:2];

endmodule
