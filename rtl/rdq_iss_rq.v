// ============================================================================
// rdq_iss_rq.v : report queue and retire output register
// ============================================================================

module rdq_iss_rq (
    clk,
    rst_n,
    rq_push,
    rq_push_tag,
    rq_push_flags,
    rq_push_trap,
    rq_push_cause,
    rq_push_host,
    rq_push_pending,
    rq_push_store,
    rq_push_index,
    rq_fill,
    rq_fill_index,
    rq_fill_flags,
    rq_fill_chk,
    rq_store_fill,
    rq_store_error,
    rq_full,
    retire_valid,
    retire_ready,
    retire_tag,
    retire_flags,
    retire_trap,
    retire_cause,
    retire_host
);

  `include "rdq_defs.vh"

  localparam integer RQ_CNT_W = RDQ_RQ_IDX_W + 1;
  localparam integer RQ_ST_CNT_W = RDQ_SQ_IDX_W + 1;

  // Entry layout
  localparam integer RQ_HOST_LO = 0;
  localparam integer RQ_CAUSE_LO = RQ_HOST_LO + RDQ_HOST_W;
  localparam integer RQ_TRAP_BIT = RQ_CAUSE_LO + RDQ_CAUSE_W;
  localparam integer RQ_FLAGS_LO = RQ_TRAP_BIT + 1;
  localparam integer RQ_TAG_LO = RQ_FLAGS_LO + RDQ_FLAG_W;
  localparam integer RQ_W = RQ_TAG_LO + RDQ_TAG_W;

  input wire clk;
  input wire rst_n;

  // Commit side
  input wire rq_push;
  input wire [RDQ_TAG_W-1:0] rq_push_tag;
  input wire [RDQ_FLAG_W-1:0] rq_push_flags;
  input wire rq_push_trap;
  input wire [RDQ_CAUSE_W-1:0] rq_push_cause;
  input wire [RDQ_HOST_W-1:0] rq_push_host;
  output wire rq_full;

  // Placeholders, completed later in place
  input wire rq_push_pending;
  input wire rq_push_store;
  output wire [RDQ_RQ_IDX_W-1:0] rq_push_index;
  input wire rq_fill;
  input wire [RDQ_RQ_IDX_W-1:0] rq_fill_index;
  input wire [RDQ_FLAG_W-1:0] rq_fill_flags;
  input wire [RDQ_CHK_W-1:0] rq_fill_chk;
  input wire rq_store_fill;
  input wire rq_store_error;

  // Retire port
  output wire retire_valid;
  input wire retire_ready;
  output wire [RDQ_TAG_W-1:0] retire_tag;
  output wire [RDQ_FLAG_W-1:0] retire_flags;
  output wire retire_trap;
  output wire [RDQ_CAUSE_W-1:0] retire_cause;
  output wire [RDQ_HOST_W-1:0] retire_host;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  reg  [RDQ_RQ_IDX_W-1:0] rq_head_q;
  reg  [RDQ_RQ_IDX_W-1:0] rq_tail_q;
  reg  [    RQ_CNT_W-1:0] rq_count_q;
  wire                    rq_pop;
  reg                     rq_out_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_head_q  <= {RDQ_RQ_IDX_W{1'b0}};
      rq_tail_q  <= {RDQ_RQ_IDX_W{1'b0}};
      rq_count_q <= {RQ_CNT_W{1'b0}};
    end else begin
      if (rq_push) begin
        rq_tail_q <= rq_tail_q + 1'b1;
      end
      if (rq_pop) begin
        rq_head_q <= rq_head_q + 1'b1;
      end
      if (rq_push != rq_pop) begin
        rq_count_q <= rq_push ? rq_count_q + 1'b1 : rq_count_q - 1'b1;
      end
    end
  end

  // Commit sees 64 places, the output register included.
  assign rq_full       = (rq_count_q == RDQ_RQ_DEPTH[RQ_CNT_W-1:0]) ||
      (rq_out_valid_q && (rq_count_q == RDQ_RQ_DEPTH[RQ_CNT_W-1:0] - 1'b1));
  assign rq_push_index = rq_tail_q;

  // --------------------------------------------------------------------------
  // Store placeholders
  // --------------------------------------------------------------------------
  // The L1 accepts stores in commit order, so the report index of each
  // committed store waits in a small FIFO and the oldest one is completed.
  // A store error can come while that store is still offered. It marks the
  // oldest report as the error report, and the acceptance completes it later.
  reg  [RDQ_SQ_IDX_W-1:0] rq_st_head_q;
  reg  [RDQ_SQ_IDX_W-1:0] rq_st_tail_q;
  reg  [ RQ_ST_CNT_W-1:0] rq_st_count_q;
  wire [RDQ_RQ_IDX_W-1:0] rq_st_fill_index;
  wire                    rq_store_waiting;

  wire                    rq_st_push = rq_push && rq_push_pending && rq_push_store;
  wire                    rq_st_pop = rq_store_fill && rq_store_waiting;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_st_head_q  <= {RDQ_SQ_IDX_W{1'b0}};
      rq_st_tail_q  <= {RDQ_SQ_IDX_W{1'b0}};
      rq_st_count_q <= {RQ_ST_CNT_W{1'b0}};
    end else begin
      if (rq_st_push) begin
        rq_st_tail_q <= rq_st_tail_q + 1'b1;
      end
      if (rq_st_pop) begin
        rq_st_head_q <= rq_st_head_q + 1'b1;
      end
      if (rq_st_push != rq_st_pop) begin
        rq_st_count_q <= rq_st_push ? rq_st_count_q + 1'b1 : rq_st_count_q - 1'b1;
      end
    end
  end

  wire [RDQ_SQ_DEPTH*RDQ_RQ_IDX_W-1:0] rq_st_all;

  genvar store;
  generate
    for (store = 0; store < RDQ_SQ_DEPTH; store = store + 1) begin : gen_store
      reg [RDQ_RQ_IDX_W-1:0] index_q;

      always @(posedge clk) begin
        if (rq_st_push && (rq_st_tail_q == store)) begin
          index_q <= rq_tail_q;
        end
      end

      assign rq_st_all[store*RDQ_RQ_IDX_W+:RDQ_RQ_IDX_W] = index_q;
    end
  endgenerate

  assign rq_st_fill_index = rq_st_all[rq_st_head_q*RDQ_RQ_IDX_W+:RDQ_RQ_IDX_W];
  assign rq_store_waiting = (rq_st_count_q != {RQ_ST_CNT_W{1'b0}});

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------
  wire [RQ_W-1:0] rq_in = {rq_push_tag, rq_push_flags, rq_push_trap, rq_push_cause, rq_push_host};
  wire [RDQ_RQ_DEPTH*RQ_W-1:0] rq_all;
  wire [RDQ_RQ_DEPTH-1:0] rq_pending;

  // A placeholder completed with an error becomes a CHK trap report.
  wire rq_fill_error = |rq_fill_chk;
  wire [RDQ_CHK_W-1:0] rq_store_chk = {{(RDQ_CHK_W - 1) {1'b0}}, 1'b1} << RDQ_CHK_STORE;
  wire [RQ_TAG_LO-1:0] rq_fill_trap = {
    {RDQ_FLAG_W{1'b0}}, 1'b1, RDQ_CAUSE_CHK, {(RDQ_HOST_W - RDQ_CHK_W) {1'b0}}, rq_fill_chk
  };
  wire [RQ_TAG_LO-1:0] rq_store_trap = {
    {RDQ_FLAG_W{1'b0}}, 1'b1, RDQ_CAUSE_CHK, {(RDQ_HOST_W - RDQ_CHK_W) {1'b0}}, rq_store_chk
  };

  genvar entry;
  generate
    for (entry = 0; entry < RDQ_RQ_DEPTH; entry = entry + 1) begin : gen_entry
      reg  [RQ_W-1:0] report_q;
      reg             pending_q;

      wire            push_hit = rq_push && (rq_tail_q == entry);
      wire            fill_hit = rq_fill && (rq_fill_index == entry);
      wire            store_head = rq_store_waiting && (rq_st_fill_index == entry);
      wire            store_hit = rq_store_fill && store_head;
      wire            store_bad = rq_store_error && store_head;

      always @(posedge clk) begin
        if (push_hit) begin
          report_q <= rq_in;
        end else if (fill_hit && rq_fill_error) begin
          report_q[RQ_TAG_LO-1:0] <= rq_fill_trap;
        end else if (fill_hit) begin
          report_q[RQ_FLAGS_LO+:RDQ_FLAG_W] <= rq_fill_flags;
        end else if (store_bad) begin
          report_q[RQ_TAG_LO-1:0] <= rq_store_trap;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q <= 1'b0;
        end else if (push_hit) begin
          pending_q <= rq_push_pending;
        end else if (fill_hit || store_hit) begin
          pending_q <= 1'b0;
        end
      end

      assign rq_all[entry*RQ_W+:RQ_W] = report_q;
      assign rq_pending[entry] = pending_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Retire output register
  // --------------------------------------------------------------------------
  // The oldest report moves into the output register once it is complete and
  // the register is empty or being taken, so a placeholder at the head holds
  // back every report behind it and the port still takes one per cycle.
  reg  [RQ_W-1:0] rq_out_q;

  wire [RQ_W-1:0] rq_head = rq_all[rq_head_q*RQ_W+:RQ_W];
  wire            rq_head_complete = (rq_count_q != {RQ_CNT_W{1'b0}}) && !rq_pending[rq_head_q];
  wire            rq_take = rq_out_valid_q && retire_ready;

  assign rq_pop = rq_head_complete && (!rq_out_valid_q || retire_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_out_valid_q <= 1'b0;
    end else if (rq_pop) begin
      rq_out_valid_q <= 1'b1;
    end else if (rq_take) begin
      rq_out_valid_q <= 1'b0;
    end
  end

  // Reset so that retire_trap and retire_cause are known before the first
  // report, although retire_valid is low then.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_out_q <= {RQ_W{1'b0}};
    end else if (rq_pop) begin
      rq_out_q <= rq_head;
    end
  end

  assign retire_valid = rq_out_valid_q;
  assign retire_tag   = rq_out_q[RQ_TAG_LO+:RDQ_TAG_W];
  assign retire_flags = rq_out_q[RQ_FLAGS_LO+:RDQ_FLAG_W];
  assign retire_trap  = rq_out_q[RQ_TRAP_BIT];
  assign retire_cause = rq_out_q[RQ_CAUSE_LO+:RDQ_CAUSE_W];
  assign retire_host  = rq_out_q[RQ_HOST_LO+:RDQ_HOST_W];

endmodule
