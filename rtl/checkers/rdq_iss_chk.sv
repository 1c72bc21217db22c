// ============================================================================
// rdq_iss_chk.sv : assertions on issue, buffer, scoreboard, retire
// ============================================================================

module rdq_iss_chk (
    clk,
    rst_n,
    issue_ready,
    retire_valid,
    retire_ready,
    retire_fields,
    iq_push,
    iq_pop,
    iq_count,
    rq_push,
    rq_count,
    trap_take,
    trap_pending,
    cb_alloc,
    cb_commit,
    cb_pipe_wb,
    cb_pipe_index,
    cb_valid,
    cb_done,
    cb_head,
    cb_tail,
    cb_count,
    cb_write_reg,
    cb_dst,
    sb_pending,
    sb_producers,
    slot_arrival,
    slot_pipe_busy,
    pipe_issue,
    valid_e4
);

  `include "rdq_defs.vh"

  localparam integer CHK_RETIRE_W = RDQ_TAG_W + RDQ_FLAG_W + 1 + RDQ_CAUSE_W + RDQ_HOST_W;
  localparam integer CHK_IQ_CNT_W = 2;
  localparam integer CHK_RQ_CNT_W = RDQ_RQ_IDX_W + 1;
  localparam integer CHK_CB_CNT_W = RDQ_CB_IDX_W + 1;

  input logic clk;
  input logic rst_n;

  // Ports
  input logic issue_ready;
  input logic retire_valid;
  input logic retire_ready;
  input logic [CHK_RETIRE_W-1:0] retire_fields;

  // Queues
  input logic iq_push;
  input logic iq_pop;
  input logic [CHK_IQ_CNT_W-1:0] iq_count;
  input logic rq_push;
  input logic [CHK_RQ_CNT_W-1:0] rq_count;
  input logic trap_take;
  input logic trap_pending;

  // Completion buffer
  input logic cb_alloc;
  input logic cb_commit;
  input logic cb_pipe_wb;
  input logic [RDQ_CB_IDX_W-1:0] cb_pipe_index;
  input logic [RDQ_CB_DEPTH-1:0] cb_valid;
  input logic [RDQ_CB_DEPTH-1:0] cb_done;
  input logic [RDQ_CB_IDX_W-1:0] cb_head;
  input logic [RDQ_CB_IDX_W-1:0] cb_tail;
  input logic [CHK_CB_CNT_W-1:0] cb_count;
  input logic [RDQ_CB_DEPTH-1:0] cb_write_reg;
  input logic [RDQ_CB_DEPTH*RDQ_REG_W-1:0] cb_dst;

  // Scoreboard
  input logic [RDQ_NREG-1:0] sb_pending;
  input logic [RDQ_NREG*RDQ_CB_IDX_W-1:0] sb_producers;

  // E4 slot
  input logic slot_arrival;
  input logic slot_pipe_busy;
  input logic pipe_issue;
  input logic valid_e4;

  // --------------------------------------------------------------------------
  // Port handshakes
  // --------------------------------------------------------------------------
  a_retire_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) || !$past(
      retire_valid && !retire_ready
  ) || (retire_valid && retire_fields == $past(
      retire_fields
  )));

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) || !issue_ready);

  a_ready_trap :
  assert property (@(posedge clk) disable iff (!rst_n) !trap_pending || !issue_ready);

  // --------------------------------------------------------------------------
  // Queue bounds
  // --------------------------------------------------------------------------
  a_iq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) iq_count <= CHK_IQ_CNT_W'(RDQ_IQ_DEPTH));

  a_iq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(iq_push && !iq_pop && iq_count == CHK_IQ_CNT_W'(RDQ_IQ_DEPTH)));

  a_iq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(iq_pop && iq_count == 0));

  a_rq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rq_count <= CHK_RQ_CNT_W'(RDQ_RQ_DEPTH));

  a_rq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(rq_push && rq_count == CHK_RQ_CNT_W'(RDQ_RQ_DEPTH)));

  a_rq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(retire_valid && retire_ready && rq_count == 0));

  // --------------------------------------------------------------------------
  // Completion buffer order
  // --------------------------------------------------------------------------
  a_cb_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(cb_valid) == cb_count);

  a_cb_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      cb_tail == RDQ_CB_IDX_W'(cb_head + cb_count));

  a_cb_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) !cb_alloc || !cb_valid[cb_tail]);

  a_cb_commit_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cb_commit || (cb_valid[cb_head] && cb_done[cb_head]));

  a_cb_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cb_pipe_wb || (cb_valid[cb_pipe_index] && !cb_done[cb_pipe_index]));

  genvar entry;
  generate
    for (entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_entry
      // Valid entries are exactly the count entries from the head.
      a_cb_window :
      assert property (@(posedge clk) disable iff (!rst_n)
          cb_valid[entry] == (CHK_CB_CNT_W'(RDQ_CB_IDX_W'(entry - cb_head)) < cb_count));

      // An entry leaves only by commit at the head or by a trap.
      a_cb_kept :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          rst_n
      ) || !$past(
          cb_valid[entry]
      ) || cb_valid[entry] || $past(
          trap_take
      ) || $past(
          cb_commit && cb_head == entry
      ));

      a_cb_done_valid :
      assert property (@(posedge clk) disable iff (!rst_n) !cb_done[entry] || cb_valid[entry]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  genvar reg_index;
  generate
    for (reg_index = 0; reg_index < RDQ_NREG; reg_index++) begin : gen_reg
      wire [RDQ_CB_IDX_W-1:0] producer = sb_producers[reg_index*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];

      // A pending register names a valid entry that writes it.
      a_sb_producer :
      assert property (@(posedge clk) disable iff (!rst_n)
          !sb_pending[reg_index] || (cb_valid[producer] && cb_write_reg[producer] &&
          cb_dst[producer*RDQ_REG_W+:RDQ_REG_W] == reg_index));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // E4 slot
  // --------------------------------------------------------------------------
  a_e4_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_arrival && valid_e4));

  a_e4_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) !(pipe_issue && slot_pipe_busy));

endmodule
