// ============================================================================
// rdq_iss_eng_chk.sv : assertions on early commit, placeholders, E4 slot
// ============================================================================

module rdq_iss_eng_chk (
    clk,
    rst_n,
    cb_alloc,
    cb_commit,
    cb_flush,
    cb_tail,
    cb_head,
    cb_valid,
    cb_done,
    cb_div,
    cb_write_reg,
    cb_dst,
    sb_pending,
    sb_div,
    div_issue,
    div_k,
    div_ec_valid,
    div_ec_ok,
    div_early_commit,
    div_finish,
    div_early,
    xcv_issue,
    rf_wen0,
    rf_waddr0,
    rf_wen1,
    rf_waddr1,
    st_commit,
    rq_push,
    rq_push_pending,
    rq_push_index,
    rq_fill,
    rq_fill_index,
    rq_store_fill,
    rq_store_index,
    rq_pending,
    rq_head,
    rq_pop,
    slot_inject_hit,
    slot_inject,
    valid_e3
);

  `include "rdq_defs.vh"

  localparam integer CHK_K_W = 6;
  localparam integer CHK_LEFT_W = 7;
  localparam integer CHK_E4_TO_E8 = 4;
  localparam integer CHK_RECORDS = 4;

  input logic clk;
  input logic rst_n;

  // Completion buffer
  input logic cb_alloc;
  input logic cb_commit;
  input logic cb_flush;
  input logic [RDQ_CB_IDX_W-1:0] cb_tail;
  input logic [RDQ_CB_IDX_W-1:0] cb_head;
  input logic [RDQ_CB_DEPTH-1:0] cb_valid;
  input logic [RDQ_CB_DEPTH-1:0] cb_done;
  input logic [RDQ_CB_DEPTH-1:0] cb_div;
  input logic [RDQ_CB_DEPTH-1:0] cb_write_reg;
  input logic [RDQ_CB_DEPTH*RDQ_REG_W-1:0] cb_dst;

  // Scoreboard
  input logic [RDQ_NREG-1:0] sb_pending;
  input logic [RDQ_NREG-1:0] sb_div;

  // Divide in flight
  input logic div_issue;
  input logic [CHK_K_W-1:0] div_k;
  input logic div_ec_valid;
  input logic div_ec_ok;
  input logic div_early_commit;
  input logic div_finish;
  input logic div_early;

  // Radix conversion leaving IS
  input logic xcv_issue;

  // Register write ports
  input logic rf_wen0;
  input logic [RDQ_REG_W-1:0] rf_waddr0;
  input logic rf_wen1;
  input logic [RDQ_REG_W-1:0] rf_waddr1;

  // Report queue
  input logic st_commit;
  input logic rq_push;
  input logic rq_push_pending;
  input logic [RDQ_RQ_IDX_W-1:0] rq_push_index;
  input logic rq_fill;
  input logic [RDQ_RQ_IDX_W-1:0] rq_fill_index;
  input logic rq_store_fill;
  input logic [RDQ_RQ_IDX_W-1:0] rq_store_index;
  input logic [RDQ_RQ_DEPTH-1:0] rq_pending;
  input logic [RDQ_RQ_IDX_W-1:0] rq_head;
  input logic rq_pop;

  // E4 slot
  input logic [CHK_RECORDS-1:0] slot_inject_hit;
  input logic slot_inject;
  input logic valid_e3;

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
  // Divide reference
  // --------------------------------------------------------------------------
  // The divide leaves E8 k + 4 cycles after IS unless a trap cancels it
  // before its early commit. Its destination and placeholder are taken at
  // the early commit, and a later port 0 write of the destination marks it
  // overwritten.
  logic                    chk_live;
  logic                    chk_ok;
  logic                    chk_early;
  logic [  CHK_LEFT_W-1:0] chk_left;
  logic [RDQ_CB_IDX_W-1:0] chk_index;
  logic [   RDQ_REG_W-1:0] chk_dst;
  logic [RDQ_RQ_IDX_W-1:0] chk_report;
  logic                    chk_over;

  wire                     chk_due = chk_live && chk_left == '0;
  wire  [   RDQ_REG_W-1:0] chk_head_dst = cb_dst[cb_head*RDQ_REG_W+:RDQ_REG_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_live  <= 1'b0;
      chk_ok    <= 1'b0;
      chk_early <= 1'b0;
    end else if (div_issue) begin
      chk_live  <= 1'b1;
      chk_ok    <= 1'b0;
      chk_early <= 1'b0;
      chk_left  <= CHK_LEFT_W'(div_k) + CHK_LEFT_W'(CHK_E4_TO_E8 - 1);
      chk_index <= cb_tail;
    end else if (chk_due || (cb_flush && !chk_early)) begin
      chk_live  <= 1'b0;
      chk_ok    <= 1'b0;
      chk_early <= 1'b0;
    end else begin
      if (chk_live) begin
        chk_left <= chk_left - 1'b1;
      end
      if (div_ec_valid && chk_live) begin
        chk_ok <= div_ec_ok;
      end
      if (div_early_commit) begin
        chk_early  <= 1'b1;
        chk_dst    <= chk_head_dst;
        chk_report <= rq_push_index;
      end
    end
  end

  always @(posedge clk) begin
    if (div_early_commit) begin
      chk_over <= 1'b0;
    end else if (rf_wen0 && rf_waddr0 == chk_dst) begin
      chk_over <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Store placeholders
  // --------------------------------------------------------------------------
  logic [RDQ_RQ_IDX_W-1:0] chk_stores      [$];
  logic [RDQ_RQ_DEPTH-1:0] chk_store_owned;
  logic [RDQ_RQ_DEPTH-1:0] chk_store_twice;
  logic                    chk_store_any;
  logic [RDQ_RQ_IDX_W-1:0] chk_store_first;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_stores.delete();
    end else begin
      if (rq_store_fill && chk_stores.size() != 0) begin
        void'(chk_stores.pop_front());
      end
      if (st_commit) begin
        chk_stores.push_back(rq_push_index);
      end
    end
  end

  always_comb begin
    chk_store_owned = '0;
    chk_store_twice = '0;
    foreach (chk_stores[place]) begin
      chk_store_twice[chk_stores[place]] = chk_store_owned[chk_stores[place]];
      chk_store_owned[chk_stores[place]] = 1'b1;
    end
    chk_store_any   = chk_stores.size() != 0;
    chk_store_first = chk_store_any ? chk_stores[0] : '0;
  end

  // --------------------------------------------------------------------------
  // Completion buffer and scoreboard with early commit
  // --------------------------------------------------------------------------
  // An undone entry commits only as the early commit of the divide in
  // flight, after a decision that allowed it, or as a parity trap.
  wire chk_early_allowed = chk_live && chk_ok && !chk_early && chk_index == cb_head &&
      cb_div[cb_head] && !div_finish;

  // An operand parity error traps without waiting for the result.
  wire chk_par_trap = rdq_iss.u_cb.cb_par_trap_all[cb_head];

  a_eng_commit_undone :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      cb_commit && !cb_done[cb_head] |-> (chk_early_allowed && div_early_commit) || chk_par_trap);

  a_eng_early_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      div_early_commit |-> cb_commit && !cb_done[cb_head]);

  a_eng_early_state :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) div_early == chk_early);

  a_eng_div_dst_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_early && !chk_over |-> sb_pending[chk_dst]);

  genvar reg_index;
  generate
    for (reg_index = 0; reg_index < RDQ_NREG; reg_index++) begin : gen_reg
      // A register waits for the divide only as its destination, not yet
      // overwritten.
      a_eng_sb_div_owner :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          sb_div[reg_index] |->
          sb_pending[reg_index] && chk_early && !chk_over && chk_dst == reg_index);
    end
  endgenerate

  genvar entry;
  generate
    for (entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_entry
      wire [RDQ_REG_W-1:0] dst = cb_dst[entry*RDQ_REG_W+:RDQ_REG_W];

      // A valid writer in the buffer keeps the divide off its register.
      a_eng_sb_writer_owner :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          cb_valid[entry] && cb_write_reg[entry] |-> sb_pending[dst] && !sb_div[dst]);

      // An undone divide entry is the divide in flight before early commit.
      a_eng_cb_div_entry :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          cb_valid[entry] && cb_div[entry] && !cb_done[entry] |->
          chk_live && !chk_early && chk_index == entry);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Radix conversions
  // --------------------------------------------------------------------------
  // A conversion can trap, so it keeps its entry until its result is
  // written, like every operation other than a divide.
  logic [RDQ_CB_DEPTH-1:0] chk_xcv_entry;

  always @(posedge clk) begin
    if (cb_alloc) begin
      chk_xcv_entry[cb_tail] <= xcv_issue;
    end
  end

  a_eng_xcv_no_early :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(cb_commit && cb_valid[cb_head] && chk_xcv_entry[cb_head] && !cb_done[cb_head] &&
      !chk_par_trap));

  generate
    for (entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_xcv_entry
      a_eng_xcv_not_div :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          !(cb_valid[entry] && chk_xcv_entry[entry] && cb_div[entry]));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Decimal fused multiply-add
  // --------------------------------------------------------------------------
  // A decimal FMA can trap, so it never commits early either. The slot's
  // ports are reached upward through rdq_iss.
  logic [RDQ_CB_DEPTH-1:0] chk_dfma_entry;

  wire chk_dfma_issue = rdq_iss.u_slot.slot_reserve && rdq_iss.u_slot.slot_dmul &&
      rdq_iss.u_slot.slot_opcode == RDQ_OP_FMA;

  always @(posedge clk) begin
    if (cb_alloc) begin
      chk_dfma_entry[cb_tail] <= chk_dfma_issue;
    end
  end

  a_eng_dfma_no_early :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(cb_commit && cb_valid[cb_head] && chk_dfma_entry[cb_head] && !cb_done[cb_head] &&
      !chk_par_trap));

  generate
    for (entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_dfma_entry
      a_eng_dfma_not_div :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          !(cb_valid[entry] && chk_dfma_entry[entry] && cb_div[entry]));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Register write port 1
  // --------------------------------------------------------------------------
  // A port 0 write of the same register in the same cycle wins in the
  // register file.
  a_eng_port1_write :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rf_wen1 == (div_finish && chk_early && !chk_over));

  a_eng_port1_reg :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rf_wen1 |-> rf_waddr1 == chk_dst);

  // --------------------------------------------------------------------------
  // Divide through a trap
  // --------------------------------------------------------------------------
  a_eng_div_due :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) div_finish == chk_due);

  a_eng_div_fill :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      div_finish && chk_early |-> rq_fill && rq_fill_index == chk_report &&
      rq_pending[chk_report]);

  a_eng_fill_early :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rq_fill |-> div_finish && chk_early);

  a_eng_div_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_early |-> rq_pending[chk_report]);

  // --------------------------------------------------------------------------
  // Report placeholders
  // --------------------------------------------------------------------------
  a_eng_placeholder_push :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rq_push |-> rq_push_pending == (div_early_commit || st_commit));

  a_eng_store_oldest :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rq_store_fill |-> chk_store_any && rq_store_index == chk_store_first &&
      rq_pending[rq_store_index]);

  a_eng_retire_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rq_pop |-> !rq_pending[rq_head]);

  // Every waiting placeholder has exactly one completer.
  generate
    for (entry = 0; entry < RDQ_RQ_DEPTH; entry++) begin : gen_report
      wire div_of = chk_early && chk_report == entry;

      a_eng_placeholder_owner :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          rq_pending[entry] == (div_of || chk_store_owned[entry]) &&
          !(div_of && chk_store_owned[entry]) && !chk_store_twice[entry]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // E4 slot
  // --------------------------------------------------------------------------
  a_eng_e4_one_record :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      (slot_inject_hit & (slot_inject_hit - 1'b1)) == '0);

  a_eng_e4_free :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(slot_inject && valid_e3));

endmodule
