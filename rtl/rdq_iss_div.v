// ============================================================================
// rdq_iss_div.v : divide in flight, early commit and cancel
// ============================================================================

module rdq_iss_div (
    clk,
    rst_n,
    div_issue,
    div_issue_index,
    div_issue_tag,
    div_trap,
    div_ec_valid,
    div_ec_ok,
    div_early_commit,
    div_commit_dst,
    div_commit_report,
    div_finish,
    div_port0_write,
    div_port0_addr,
    div_index,
    div_tag,
    div_dst,
    div_report,
    div_early,
    div_mark,
    div_cancel,
    div_owns_dst,
    div_write
);

  `include "rdq_defs.vh"

  input wire clk;
  input wire rst_n;

  // Divide leaving IS
  input wire div_issue;
  input wire [RDQ_CB_IDX_W-1:0] div_issue_index;
  input wire [RDQ_TAG_W-1:0] div_issue_tag;

  // Trap taken at the head
  input wire div_trap;

  // Decision of the divide engine, three cycles after IS
  input wire div_ec_valid;
  input wire div_ec_ok;

  // Early commit at the head
  input wire div_early_commit;
  input wire [RDQ_REG_W-1:0] div_commit_dst;
  input wire [RDQ_RQ_IDX_W-1:0] div_commit_report;

  // Result at E8
  input wire div_finish;

  // Commit writes through register port 0
  input wire div_port0_write;
  input wire [RDQ_REG_W-1:0] div_port0_addr;

  output wire [RDQ_CB_IDX_W-1:0] div_index;
  output wire [RDQ_TAG_W-1:0] div_tag;
  output wire [RDQ_REG_W-1:0] div_dst;
  output wire [RDQ_RQ_IDX_W-1:0] div_report;
  output wire div_early;
  output wire div_mark;
  output wire div_cancel;
  output wire div_owns_dst;
  output wire div_write;

  // --------------------------------------------------------------------------
  // Divide state
  // --------------------------------------------------------------------------
  reg                    div_live_q;
  reg                    div_early_q;
  reg                    div_write_q;
  reg [RDQ_CB_IDX_W-1:0] div_index_q;
  reg [   RDQ_TAG_W-1:0] div_tag_q;
  reg [   RDQ_REG_W-1:0] div_dst_q;
  reg [RDQ_RQ_IDX_W-1:0] div_report_q;

  assign div_cancel = div_trap && div_live_q && !div_early_q;

  // A new divide can issue in the cycle the previous one leaves E8, so the
  // issue wins over the finish.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_live_q <= 1'b0;
    end else if (div_issue) begin
      div_live_q <= 1'b1;
    end else if (div_cancel || div_finish) begin
      div_live_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_early_q <= 1'b0;
    end else if (div_early_commit) begin
      div_early_q <= 1'b1;
    end else if (div_finish) begin
      div_early_q <= 1'b0;
    end
  end

  // The register write is dropped once a younger commit has written the
  // destination, because the younger value must remain.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_write_q <= 1'b0;
    end else if (div_early_commit) begin
      div_write_q <= 1'b1;
    end else if (div_finish || (div_port0_write && (div_port0_addr == div_dst_q))) begin
      div_write_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (div_issue) begin
      div_index_q <= div_issue_index;
      div_tag_q   <= div_issue_tag;
    end
  end

  always @(posedge clk) begin
    if (div_early_commit) begin
      div_dst_q    <= div_commit_dst;
      div_report_q <= div_commit_report;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign div_index    = div_index_q;
  assign div_tag      = div_tag_q;
  assign div_dst      = div_dst_q;
  assign div_report   = div_report_q;
  assign div_early    = div_early_q;
  assign div_mark     = div_ec_valid && div_ec_ok && div_live_q && !div_early_q;
  assign div_owns_dst = div_early_q && div_write_q;
  assign div_write    = div_finish && div_early_q && div_write_q;

endmodule
