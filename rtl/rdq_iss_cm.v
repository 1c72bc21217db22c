// ============================================================================
// rdq_iss_cm.v : commit, trap take and report fields
// ============================================================================

module rdq_iss_cm (
    clk,
    rst_n,
    cb_head_ready,
    cb_head_trap,
    cb_head_ready_trap,
    cb_head_ready_write,
    cb_head_dst,
    cb_head_host_result,
    cb_head_ill,
    cb_head_load_error,
    cb_head_rdcr,
    cb_head_store,
    cb_head_early,
    cb_head_data,
    cb_head_flags,
    cb_head_error,
    cb_head_psrc,
    cb_head_chk,
    iss_defer_cm,
    rq_full,
    cr_value,
    cr_enables,
    trap_ack,
    iss_commit_cm,
    iss_early_cm,
    iss_retire_cm,
    iss_trap_cm,
    iss_flush_cm,
    iss_trap_pending_q,
    iss_iq_hold,
    iss_cause_cm,
    iss_report_flags_cm,
    iss_placeholder_cm,
    iss_host_cm,
    iss_st_commit,
    iss_st_data,
    rf_wen0,
    rf_waddr0,
    rf_wdata0
);

  `include "rdq_defs.vh"

  input wire clk;
  input wire rst_n;

  // Head of the completion buffer
  input wire cb_head_ready;
  input wire cb_head_trap;
  input wire cb_head_ready_trap;
  input wire cb_head_ready_write;
  input wire [RDQ_REG_W-1:0] cb_head_dst;
  input wire cb_head_host_result;
  input wire cb_head_ill;
  input wire cb_head_load_error;
  input wire cb_head_rdcr;
  input wire cb_head_store;
  input wire cb_head_early;
  input wire [RDQ_DATA_W-1:0] cb_head_data;
  input wire [RDQ_FLAG_W-1:0] cb_head_flags;
  input wire cb_head_error;
  input wire [RDQ_PSRC_W-1:0] cb_head_psrc;
  input wire [RDQ_CHK_W-1:0] cb_head_chk;

  // Error found after its operation committed
  input wire iss_defer_cm;

  // Report queue and control register
  input wire rq_full;
  input wire [RDQ_HOST_W-1:0] cr_value;
  input wire [RDQ_FLAG_W-1:0] cr_enables;
  input wire trap_ack;

  // Commit
  output wire iss_commit_cm;
  output wire iss_early_cm;
  output wire iss_retire_cm;
  output wire iss_trap_cm;
  output wire iss_flush_cm;
  output reg iss_trap_pending_q;
  output wire iss_iq_hold;

  // Report
  output reg [RDQ_CAUSE_W-1:0] iss_cause_cm;
  output wire [RDQ_FLAG_W-1:0] iss_report_flags_cm;
  output wire iss_placeholder_cm;
  output reg [RDQ_HOST_W-1:0] iss_host_cm;

  // Store queue and register write port 0
  output wire iss_st_commit;
  output wire [RDQ_DATA_W-1:0] iss_st_data;
  output wire rf_wen0;
  output wire [RDQ_REG_W-1:0] rf_waddr0;
  output wire [RDQ_DATA_W-1:0] rf_wdata0;

  // --------------------------------------------------------------------------
  // Commit and traps
  // --------------------------------------------------------------------------
  // A control register read waits at the head until no early-committed
  // divide is left, so that the sticky flags it returns are complete. The
  // completion buffer forms the head terms per entry before its one-hot
  // select, so only the report queue space is added here.
  assign iss_commit_cm = cb_head_ready && !rq_full && !iss_defer_cm;
  wire [RDQ_FLAG_W-1:0] iss_trap_flags_cm = cb_head_flags & cr_enables;
  assign iss_trap_cm   = cb_head_trap;
  assign iss_early_cm  = iss_commit_cm && cb_head_early;
  assign iss_retire_cm = iss_commit_cm && !iss_trap_cm && !cb_head_early;

  // The cause is formed only for a trap. An early-committed divide is not
  // done, so its entry still holds the flags of an older occupant. Parity
  // and residue errors come ahead of every other cause.
  wire iss_par_cm = |cb_head_psrc;
  wire iss_chk_cm = |cb_head_chk;

  always @(*) begin
    if (!iss_trap_cm) begin
      iss_cause_cm = RDQ_CAUSE_NONE;
    end else if (iss_par_cm) begin
      iss_cause_cm = RDQ_CAUSE_PAR;
    end else if (iss_chk_cm) begin
      iss_cause_cm = RDQ_CAUSE_CHK;
    end else if (cb_head_ill) begin
      iss_cause_cm = RDQ_CAUSE_ILL;
    end else if (cb_head_load_error) begin
      iss_cause_cm = RDQ_CAUSE_LDERR;
    end else if (iss_trap_flags_cm[RDQ_FLAG_NV]) begin
      iss_cause_cm = RDQ_CAUSE_NV;
    end else if (iss_trap_flags_cm[RDQ_FLAG_DZ]) begin
      iss_cause_cm = RDQ_CAUSE_DZ;
    end else if (iss_trap_flags_cm[RDQ_FLAG_OF]) begin
      iss_cause_cm = RDQ_CAUSE_OF;
    end else if (iss_trap_flags_cm[RDQ_FLAG_UF]) begin
      iss_cause_cm = RDQ_CAUSE_UF;
    end else if (iss_trap_flags_cm[RDQ_FLAG_NX]) begin
      iss_cause_cm = RDQ_CAUSE_NX;
    end else begin
      iss_cause_cm = RDQ_CAUSE_NONE;
    end
  end

  // A deferred error takes the cycle: nothing commits, and everything not
  // yet committed is flushed as at a trap.
  wire iss_trap_take_cm = cb_head_ready_trap && !rq_full && !iss_defer_cm;
  assign iss_flush_cm = iss_trap_take_cm || iss_defer_cm;

  // An illegal operation never enters the pipeline, so its entry holds no
  // flags of its own and reports none. An early-committed divide pushes a
  // placeholder whose flags are filled in when it finishes.
  assign iss_report_flags_cm = (cb_head_ill || cb_head_early || cb_head_error) ?
      {RDQ_FLAG_W{1'b0}} : cb_head_flags;
  assign iss_placeholder_cm = cb_head_early || (cb_head_store && !iss_trap_cm);

  // Store to the store queue
  assign iss_st_commit = iss_retire_cm && cb_head_store;
  assign iss_st_data = cb_head_data;

  // Register write
  assign rf_wen0 = cb_head_ready_write && !rq_full && !iss_defer_cm;
  assign rf_waddr0 = cb_head_dst;
  assign rf_wdata0 = cb_head_data;

  // Host result of the report, or the error mask of a trap
  always @(*) begin
    if (iss_trap_cm && iss_par_cm) begin
      iss_host_cm = {{(RDQ_HOST_W - RDQ_PSRC_W) {1'b0}}, cb_head_psrc};
    end else if (iss_trap_cm && iss_chk_cm) begin
      iss_host_cm = {{(RDQ_HOST_W - RDQ_CHK_W) {1'b0}}, cb_head_chk};
    end else if (iss_trap_cm) begin
      iss_host_cm = {RDQ_HOST_W{1'b0}};
    end else if (cb_head_rdcr) begin
      iss_host_cm = cr_value;
    end else if (cb_head_host_result && !cb_head_early) begin
      iss_host_cm = cb_head_data[RDQ_HOST_W-1:0];
    end else begin
      iss_host_cm = {RDQ_HOST_W{1'b0}};
    end
  end

  // Trap hold until the acknowledge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_trap_pending_q <= 1'b0;
    end else if (iss_flush_cm) begin
      iss_trap_pending_q <= 1'b1;
    end else if (trap_ack) begin
      iss_trap_pending_q <= 1'b0;
    end
  end

  assign iss_iq_hold = iss_flush_cm || (iss_trap_pending_q && !trap_ack);

endmodule
