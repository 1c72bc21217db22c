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
    slot_inject,
    slot_pipe_busy,
    pipe_issue,
    valid_e3,
    engine_issue,
    engine_k,
    bmul_issue,
    xcv_issue,
    div_issue,
    div_finish,
    div_early,
    engine_e4,
    index_e4,
    opcode_e4,
    rq_full,
    rq_fill,
    rq_fill_index,
    rq_store_fill,
    rq_store_push,
    rq_push_index,
    rq_pending,
    rq_store_waiting,
    ld_alloc,
    ld_addr,
    ld_size,
    st_alloc,
    st_addr,
    st_size,
    st_commit,
    lq_full,
    sq_full,
    pipe_alloc,
    sb_div,
    cb_div,
    div_ec_valid,
    div_ec_ok,
    engine_div_e4,
    rq_fill_flags
);

  `include "rdq_defs.vh"

  localparam integer CHK_RETIRE_W = RDQ_TAG_W + RDQ_FLAG_W + 1 + RDQ_CAUSE_W + RDQ_HOST_W;
  localparam integer CHK_IQ_CNT_W = 2;
  localparam integer CHK_RQ_CNT_W = RDQ_RQ_IDX_W + 1;
  localparam integer CHK_CB_CNT_W = RDQ_CB_IDX_W + 1;
  localparam integer CHK_K_W = 6;
  localparam integer CHK_CYCLE_W = 32;
  localparam integer CHK_E4_TO_E8 = 4;
  localparam integer CHK_PIPE_E4 = 4;
  localparam integer CHK_FLAGS_LO = RDQ_HOST_W + RDQ_CAUSE_W + 1;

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

  // E4 slot and engines
  input logic slot_inject;
  input logic slot_pipe_busy;
  input logic pipe_issue;
  input logic valid_e3;
  input logic engine_issue;
  input logic [CHK_K_W-1:0] engine_k;
  input logic bmul_issue;
  input logic xcv_issue;
  input logic div_issue;
  input logic div_finish;
  input logic div_early;
  input logic engine_e4;
  input logic [RDQ_CB_IDX_W-1:0] index_e4;
  input logic [RDQ_OPC_W-1:0] opcode_e4;

  // Report placeholders
  input logic rq_full;
  input logic rq_fill;
  input logic [RDQ_RQ_IDX_W-1:0] rq_fill_index;
  input logic rq_store_fill;
  input logic rq_store_push;
  input logic [RDQ_RQ_IDX_W-1:0] rq_push_index;
  input logic [RDQ_RQ_DEPTH-1:0] rq_pending;
  input logic rq_store_waiting;

  // Memory queues
  input logic ld_alloc;
  input logic [RDQ_ADDR_W-1:0] ld_addr;
  input logic [RDQ_MSIZE_W-1:0] ld_size;
  input logic st_alloc;
  input logic [RDQ_ADDR_W-1:0] st_addr;
  input logic [RDQ_MSIZE_W-1:0] st_size;
  input logic st_commit;
  input logic lq_full;
  input logic sq_full;

  // Entries that finish in the pipeline, and registers owned by the divide
  input logic pipe_alloc;
  input logic [RDQ_NREG-1:0] sb_div;

  // Divide entries and the early-commit decision
  input logic [RDQ_CB_DEPTH-1:0] cb_div;
  input logic div_ec_valid;
  input logic div_ec_ok;
  input logic engine_div_e4;
  input logic [RDQ_FLAG_W-1:0] rq_fill_flags;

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
  // Port handshakes
  // --------------------------------------------------------------------------
  // An offered report keeps its valid and every field until it is taken.
  a_retire_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      retire_valid && !retire_ready |=> retire_valid && $stable(retire_fields));

  a_ready_after_reset :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      $past(rst_n) || !issue_ready);

  a_ready_trap :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !trap_pending || !issue_ready);

  // --------------------------------------------------------------------------
  // Queue bounds
  // --------------------------------------------------------------------------
  a_iq_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      iq_count <= CHK_IQ_CNT_W'(RDQ_IQ_DEPTH));

  a_iq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(iq_push && !iq_pop && iq_count == CHK_IQ_CNT_W'(RDQ_IQ_DEPTH)));

  a_iq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(iq_pop && iq_count == 0));

  a_rq_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rq_count <= CHK_RQ_CNT_W'(RDQ_RQ_DEPTH) &&
      rq_count + CHK_RQ_CNT_W'(retire_valid) <= CHK_RQ_CNT_W'(RDQ_RQ_DEPTH));

  a_rq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(rq_push && rq_count + CHK_RQ_CNT_W'(retire_valid) == CHK_RQ_CNT_W'(RDQ_RQ_DEPTH)));

  a_rq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(rdq_iss.u_rq.rq_pop && rq_count == 0));

  // --------------------------------------------------------------------------
  // Completion buffer order
  // --------------------------------------------------------------------------
  a_cb_count :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      $countones(cb_valid) == cb_count);

  a_cb_tail :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      cb_tail == RDQ_CB_IDX_W'(cb_head + cb_count));

  a_cb_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !cb_alloc || !cb_valid[cb_tail]);

  // --------------------------------------------------------------------------
  // Entry errors
  // --------------------------------------------------------------------------
  // The masks are read from the entry flops, and the entry check is formed
  // again from the entry's data and parity.
  localparam integer CHK_PMASK_W = RDQ_PSRC_S2 - RDQ_PSRC_S0 + 1;

  function automatic logic [RDQ_PAR_W-1:0] chk_parity(input logic [RDQ_DATA_W-1:0] value);
    for (int word = 0; word < RDQ_PAR_W; word++) begin
      chk_parity[word] = ^value[word*RDQ_WORD_W+:RDQ_WORD_W];
    end
  endfunction

  wire [  RDQ_PAR_W-1:0] chk_head_par = rdq_iss.u_cb.cb_par_all[cb_head*RDQ_PAR_W+:RDQ_PAR_W];
  wire [CHK_PMASK_W-1:0] chk_head_pmask =
      rdq_iss.u_cb.cb_psrc_all[cb_head*RDQ_PSRC_W+RDQ_PSRC_S0+:CHK_PMASK_W];
  wire [  RDQ_CHK_W-1:0] chk_head_chk = rdq_iss.u_cb.cb_chk_all[cb_head*RDQ_CHK_W+:RDQ_CHK_W];
  // The host words are judged on the values held at the end of the cycle
  // before, or on the written values in the cycle after a result write.
  logic [RDQ_CB_DEPTH-1:0] chk_host_bad_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_host_bad_q <= '0;
    end else begin
      for (int held = 0; held < RDQ_CB_DEPTH; held++) begin
        if (cb_pipe_wb && int'(cb_pipe_index) == held && cb_valid[held]) begin
          chk_host_bad_q[held] <= chk_parity(rdq_iss.u_cb.cb_pipe_data)[1:0] !=
              rdq_iss.u_cb.cb_pipe_par[1:0];
        end else if (rdq_iss.u_cb.ldq_wb_valid && int'(rdq_iss.u_cb.ldq_wb_index) == held &&
                     cb_valid[held]) begin
          chk_host_bad_q[held] <= 1'b0;
        end else begin
          chk_host_bad_q[held] <=
              chk_parity(rdq_iss.u_cb.cb_data_all[held*RDQ_DATA_W+:RDQ_DATA_W])[1:0] !=
              rdq_iss.u_cb.cb_par_all[held*RDQ_PAR_W+:2];
        end
      end
    end
  end

  wire chk_head_entry_bad = cb_done[cb_head] && rdq_iss.u_cb.cb_host_result_all[cb_head] &&
      chk_host_bad_q[cb_head];
  wire [RDQ_PSRC_W-1:0] chk_head_psrc = {chk_head_entry_bad, chk_head_pmask};
  wire chk_head_error = cb_valid[cb_head] && (chk_head_psrc != '0 || chk_head_chk != '0);

  // Report of an entry with an error
  wire [CHK_RETIRE_W-RDQ_TAG_W-1:0] chk_error_report = {
    RDQ_FLAG_W'(0),
    1'b1,
    (chk_head_psrc != '0) ? RDQ_CAUSE_PAR : RDQ_CAUSE_CHK,
    (chk_head_psrc != '0) ? RDQ_HOST_W'(chk_head_psrc) : RDQ_HOST_W'(chk_head_chk)
  };

  // Deferred errors, formed from the check line and the store response
  wire [RDQ_CHK_W-1:0] chk_div_mask = rdq_iss.u_ctl.ctl_chk_e8_q |
      (RDQ_CHK_W'(rdq_iss.add_chk_e8) << RDQ_CHK_ADD);
  wire chk_store_error = rdq_iss.rf_st_error;

  // An undone entry commits only as the early commit of the divide in
  // flight, at the head, after a decision that allowed it, with report queue
  // space and outside the cycle its result leaves E8, or as the trap of an
  // operand parity error, which needs no result.
  logic                    chk_div_live;
  logic                    chk_div_ok;
  logic                    chk_div_early;
  logic [RDQ_CB_IDX_W-1:0] chk_div_index;

  wire chk_early_allowed = chk_div_live && chk_div_ok && !chk_div_early &&
      chk_div_index == cb_head && cb_valid[cb_head] && !cb_done[cb_head] && cb_div[cb_head] &&
      !div_finish && !rq_full && !trap_take;
  wire chk_par_trap = cb_commit && chk_head_pmask != '0;
  wire chk_early_commit = cb_commit && !cb_done[cb_head] && !chk_par_trap;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_div_live  <= 1'b0;
      chk_div_ok    <= 1'b0;
      chk_div_early <= 1'b0;
    end else if (div_issue) begin
      chk_div_live  <= 1'b1;
      chk_div_ok    <= 1'b0;
      chk_div_early <= 1'b0;
      chk_div_index <= cb_tail;
    end else if (div_finish || (trap_take && !chk_div_early)) begin
      chk_div_live  <= 1'b0;
      chk_div_ok    <= 1'b0;
      chk_div_early <= 1'b0;
    end else begin
      if (div_ec_valid && chk_div_live) begin
        chk_div_ok <= div_ec_ok;
      end
      if (chk_early_commit) begin
        chk_div_early <= 1'b1;
      end
    end
  end

  a_cb_commit_done :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !cb_commit || (cb_valid[cb_head] && (cb_done[cb_head] || chk_early_allowed ||
      chk_par_trap)));

  a_div_early_state :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      div_early == chk_div_early);

  // The result of an early-committed divide goes to register port 1 and its
  // placeholder, never to the freed entry.
  a_div_early_no_entry_write :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(cb_pipe_wb && div_finish && chk_div_early));

  a_div_fill_early :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rq_fill == (div_finish && chk_div_early));

  // Destination of the early-committed divide, and whether a younger commit
  // has written it since
  logic [RDQ_REG_W-1:0] chk_div_dst;
  logic                 chk_div_overwritten;

  wire chk_div_error = div_finish && chk_div_early && chk_div_mask != '0;
  wire chk_defer = chk_div_error || chk_store_error;

  always @(posedge clk) begin
    if (chk_early_commit) begin
      chk_div_dst         <= cb_dst[cb_head*RDQ_REG_W+:RDQ_REG_W];
      chk_div_overwritten <= 1'b0;
    end else if (rdq_iss.rf_wen0 && rdq_iss.rf_waddr0 == chk_div_dst) begin
      chk_div_overwritten <= 1'b1;
    end
  end

  a_div_port1_early :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rdq_iss.rf_wen1 == (div_finish && chk_div_early && !chk_div_overwritten));

  a_div_port1_reg :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !rdq_iss.rf_wen1 || rdq_iss.rf_waddr1 == chk_div_dst);

  // A register that the divide will still write stays pending, also after a
  // trap has discarded a younger writer of it.
  a_div_dst_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(chk_div_early && !chk_div_overwritten) || sb_pending[chk_div_dst]);

  a_cb_write_once :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !cb_pipe_wb || (cb_valid[cb_pipe_index] && !cb_done[cb_pipe_index]));

  genvar entry;
  generate
    for (entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_entry
      // Valid entries are exactly the count entries from the head.
      a_cb_window :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          cb_valid[entry] == (CHK_CB_CNT_W'(RDQ_CB_IDX_W'(entry - cb_head)) < cb_count));

      // An entry leaves only by commit at the head or by a trap.
      a_cb_kept :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !$past(
          rst_n
      ) || !$past(
          cb_valid[entry]
      ) || cb_valid[entry] || $past(
          trap_take
      ) || $past(
          cb_commit && cb_head == entry
      ));

      a_cb_done_valid :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          !cb_done[entry] || cb_valid[entry]);
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  genvar reg_index;
  generate
    for (reg_index = 0; reg_index < RDQ_NREG; reg_index++) begin : gen_reg
      wire [RDQ_CB_IDX_W-1:0] producer = sb_producers[reg_index*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];

      // A pending register names a valid entry that writes it, unless it
      // waits for an early-committed divide.
      a_sb_producer :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          !sb_pending[reg_index] || sb_div[reg_index] ||
          (cb_valid[producer] && cb_write_reg[producer] &&
          cb_dst[producer*RDQ_REG_W+:RDQ_REG_W] == reg_index));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // E4 slot
  // --------------------------------------------------------------------------
  // An engine result is loaded into E4 only when E3 holds nothing.
  a_e4_single :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(slot_inject && valid_e3));

  a_e4_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(pipe_issue && slot_pipe_busy));

  // Arrival in the reserved cycle, k cycles after IS
  logic [CHK_CYCLE_W-1:0] chk_cycle;
  logic [CHK_CYCLE_W-1:0] chk_arrive    [RDQ_CB_DEPTH];
  logic [CHK_CYCLE_W-1:0] chk_bmul_last;
  logic                   chk_bmul_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_cycle     <= '0;
      chk_bmul_seen <= 1'b0;
    end else begin
      chk_cycle <= chk_cycle + 1'b1;
      if (engine_issue) begin
        chk_arrive[cb_tail] <= chk_cycle + CHK_CYCLE_W'(engine_k);
      end
      if (bmul_issue) begin
        chk_bmul_last <= chk_cycle;
        chk_bmul_seen <= 1'b1;
      end
    end
  end

  // The entry of an early-committed divide can be reused while it runs, so
  // the divide keeps its own arrival cycle.
  logic [CHK_CYCLE_W-1:0] chk_div_arrive;

  always @(posedge clk) begin
    if (div_issue) begin
      chk_div_arrive <= chk_cycle + CHK_CYCLE_W'(engine_k);
    end
  end

  a_engine_arrival :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !engine_e4 || engine_div_e4 || chk_arrive[index_e4] == chk_cycle);

  // A divide that is not cancelled arrives in E4 and leaves E8 on time, also
  // behind a trap once it has committed early.
  a_div_arrival :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(engine_e4 && engine_div_e4) || (chk_div_live && chk_div_arrive == chk_cycle));

  a_div_finish_due :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      div_finish == (chk_div_live && chk_cycle == chk_div_arrive + CHK_E4_TO_E8));

  a_bmul_interval :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !bmul_issue || !chk_bmul_seen || chk_cycle - chk_bmul_last >= $unsigned(RDQ_II_BMUL));

  // A reservation never takes a record that still counts toward E4.
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !engine_issue || (rdq_iss.u_slot.slot_load & rdq_iss.u_slot.slot_counting) == '0);

  // --------------------------------------------------------------------------
  // Radix conversions
  // --------------------------------------------------------------------------
  // A conversion holds the binary multiplier from IS to its E4 cycle, so at
  // most one is in flight. The reference keeps it until a trap or E4.
  logic chk_xcv_seen;
  logic chk_xcv_live;
  logic [CHK_CYCLE_W-1:0] chk_xcv_e4;
  logic [RDQ_CB_IDX_W-1:0] chk_xcv_index;

  wire chk_xcv_op_e4 = opcode_e4 == RDQ_OP_CVTD32 || opcode_e4 == RDQ_OP_CVTD64 ||
      opcode_e4 == RDQ_OP_CVTD128 || opcode_e4 == RDQ_OP_CVTB64 || opcode_e4 == RDQ_OP_CVTB128;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_xcv_seen <= 1'b0;
      chk_xcv_live <= 1'b0;
    end else if (xcv_issue) begin
      chk_xcv_seen  <= 1'b1;
      chk_xcv_live  <= 1'b1;
      chk_xcv_e4    <= chk_cycle + CHK_CYCLE_W'(engine_k);
      chk_xcv_index <= cb_tail;
    end else if (trap_take || (chk_xcv_live && chk_cycle == chk_xcv_e4)) begin
      chk_xcv_live <= 1'b0;
    end
  end

  // No other multiplier operation issues before the conversion's E4 cycle.
  a_xcv_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !bmul_issue || !chk_xcv_seen || chk_cycle >= chk_xcv_e4);

  // The conversion takes one binary multiplier record that no longer counts
  // toward E4, beside a BMUL or FMA record that may still count.
  a_xcv_record :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !xcv_issue || (rdq_iss.u_slot.slot_load[1:0] != 2'b00 &&
      rdq_iss.u_slot.slot_load[1:0] != 2'b11 &&
      (rdq_iss.u_slot.slot_load & rdq_iss.u_slot.slot_counting) == '0));

  // Its result enters E4 in the reserved cycle unless a trap cancelled it,
  // and a conversion result enters E4 at no other time.
  a_xcv_e4 :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(chk_xcv_live && chk_cycle == chk_xcv_e4) || (engine_e4 && index_e4 == chk_xcv_index));

  a_xcv_e4_due :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(engine_e4 && chk_xcv_op_e4) || (chk_xcv_live && chk_cycle == chk_xcv_e4));

  // One divide at a time. A new one may issue in the cycle the previous one
  // leaves E8.
  a_div_single :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !div_issue || !rdq_iss.u_div.div_live_q || div_finish);

  a_div_early_live :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !div_early || rdq_iss.u_div.div_live_q);

  // --------------------------------------------------------------------------
  // Engine classes
  // --------------------------------------------------------------------------
  // Engine and offset k of each class by opcode and format, as the
  // specification lists them. The operation in IS and its decode are reached
  // upward through rdq_iss.
  wire [RDQ_OPC_W-1:0] chk_opcode_is = rdq_iss.iq_opcode;
  wire [RDQ_FMT_W-1:0] chk_format_is = rdq_iss.iq_format;
  wire                 chk_dmul_issue = engine_issue && rdq_iss.dec_dmul;

  function automatic logic [CHK_K_W-1:0] chk_class_k(input logic [RDQ_OPC_W-1:0] opcode,
                                                      input logic [RDQ_FMT_W-1:0] format);
    logic d64;
    logic d128;
    d64  = format == RDQ_FMT_D64;
    d128 = format == RDQ_FMT_D128;
    case (opcode)
      RDQ_OP_MUL:
      chk_class_k = d64 ? CHK_K_W'(RDQ_K_DMUL16) : d128 ? CHK_K_W'(RDQ_K_DMUL34) :
          CHK_K_W'(RDQ_K_BMUL);
      RDQ_OP_FMA:
      chk_class_k = d64 ? CHK_K_W'(RDQ_K_DFMA16) : d128 ? CHK_K_W'(RDQ_K_DFMA34) :
          CHK_K_W'(RDQ_K_FMA);
      RDQ_OP_DIV:
      chk_class_k = d64 ? CHK_K_W'(RDQ_K_DDIV16) : d128 ? CHK_K_W'(RDQ_K_DDIV34) :
          CHK_K_W'(RDQ_K_BDIV);
      RDQ_OP_SQRT:
      chk_class_k = d64 ? CHK_K_W'(RDQ_K_DSQRT16) : d128 ? CHK_K_W'(RDQ_K_DSQRT34) :
          CHK_K_W'(RDQ_K_BDIV);
      RDQ_OP_CVTSF, RDQ_OP_CVTUF, RDQ_OP_CVTFS, RDQ_OP_CVTFU: chk_class_k = CHK_K_W'(RDQ_K_DCVT);
      RDQ_OP_CVTD32, RDQ_OP_CVTD64, RDQ_OP_CVTD128: chk_class_k = CHK_K_W'(RDQ_K_CVBD);
      RDQ_OP_CVTB64, RDQ_OP_CVTB128: chk_class_k = CHK_K_W'(RDQ_K_CVDB);
      default: chk_class_k = '0;
    endcase
  endfunction

  function automatic logic chk_class_dmul(input logic [RDQ_OPC_W-1:0] opcode,
                                          input logic [RDQ_FMT_W-1:0] format);
    chk_class_dmul = (opcode == RDQ_OP_MUL || opcode == RDQ_OP_FMA) &&
        (format == RDQ_FMT_D64 || format == RDQ_FMT_D128);
  endfunction

  function automatic logic chk_class_div(input logic [RDQ_OPC_W-1:0] opcode);
    chk_class_div = opcode == RDQ_OP_DIV || opcode == RDQ_OP_SQRT;
  endfunction

  a_engine_k :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !engine_issue || engine_k == chk_class_k(chk_opcode_is, chk_format_is));

  a_engine_unit :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !engine_issue || (chk_dmul_issue == chk_class_dmul(chk_opcode_is, chk_format_is) &&
      div_issue == chk_class_div(chk_opcode_is)));

  // --------------------------------------------------------------------------
  // Decimal multiplier
  // --------------------------------------------------------------------------
  // A decimal MUL or FMA holds the multiplier from IS to its E4 cycle, also
  // when a trap cancels it, and the next one may issue in that E4 cycle. The
  // reference keeps the operation live until a trap or E4.
  logic                    chk_dmul_seen;
  logic                    chk_dmul_live;
  logic [ CHK_CYCLE_W-1:0] chk_dmul_e4;
  logic [RDQ_CB_IDX_W-1:0] chk_dmul_index;

  wire chk_dmul_op_e4 = chk_class_dmul(opcode_e4, rdq_iss.iss_format_e4);
  wire chk_dmul_held = chk_dmul_seen && chk_cycle < chk_dmul_e4;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_dmul_seen <= 1'b0;
      chk_dmul_live <= 1'b0;
    end else if (chk_dmul_issue) begin
      chk_dmul_seen  <= 1'b1;
      chk_dmul_live  <= 1'b1;
      chk_dmul_e4    <= chk_cycle + CHK_CYCLE_W'(engine_k);
      chk_dmul_index <= cb_tail;
    end else if (trap_take || (chk_dmul_live && chk_cycle == chk_dmul_e4)) begin
      chk_dmul_live <= 1'b0;
    end
  end

  a_dmul_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_dmul_issue || !chk_dmul_held);

  a_dmul_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rdq_iss.slot_dmul_busy == chk_dmul_held);

  // The result enters E4 in its reserved cycle unless a trap cancelled it,
  // and a decimal multiplier result enters E4 at no other time.
  a_dmul_e4 :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(chk_dmul_live && chk_cycle == chk_dmul_e4) || (engine_e4 && index_e4 == chk_dmul_index));

  a_dmul_e4_due :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(engine_e4 && chk_dmul_op_e4) || (chk_dmul_live && chk_cycle == chk_dmul_e4));

  // A cancelled operation keeps its E4 cycle, so nothing else is reserved
  // into it.
  a_dmul_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(chk_dmul_held && ((pipe_issue && chk_cycle + CHK_PIPE_E4 == chk_dmul_e4) ||
      (engine_issue && chk_cycle + CHK_CYCLE_W'(engine_k) == chk_dmul_e4))));

  // --------------------------------------------------------------------------
  // Divide engine
  // --------------------------------------------------------------------------
  // One divide or square root at a time across both dividers. The engine is
  // held until the result is forwarded from E8, k + 4 cycles after IS, also
  // when a trap cancels the operation, and its E4 cycle stays reserved.
  logic                   chk_div_seen;
  logic [CHK_CYCLE_W-1:0] chk_div_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_div_seen <= 1'b0;
    end else if (div_issue) begin
      chk_div_seen <= 1'b1;
      chk_div_free <= chk_cycle + CHK_CYCLE_W'(engine_k) + CHK_E4_TO_E8;
    end
  end

  wire chk_div_held = chk_div_seen && chk_cycle < chk_div_free;
  wire chk_div_slot = chk_div_seen && chk_cycle < chk_div_arrive;

  a_div_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !div_issue || !chk_div_held);

  a_div_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rdq_iss.slot_div_busy == chk_div_held);

  a_div_slot_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(chk_div_slot && ((pipe_issue && chk_cycle + CHK_PIPE_E4 == chk_div_arrive) ||
      (engine_issue && chk_cycle + CHK_CYCLE_W'(engine_k) == chk_div_arrive))));

  // --------------------------------------------------------------------------
  // Report placeholders
  // --------------------------------------------------------------------------
  logic [RDQ_RQ_IDX_W-1:0] chk_store_reports[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      chk_store_reports.delete();
    end else begin
      if (rq_store_fill && chk_store_reports.size() != 0) begin
        void'(chk_store_reports.pop_front());
      end
      if (rq_store_push) begin
        chk_store_reports.push_back(rq_push_index);
      end
    end
  end

  // Store placeholders complete oldest first, and the divide fills its own.
  a_store_fill_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !rq_store_fill || rq_store_waiting);

  a_store_fill_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !rq_store_fill || (chk_store_reports.size() != 0 &&
      rq_pending[chk_store_reports[0]]));

  // A store error, with or ahead of the acceptance, marks the oldest store
  // placeholder, which stays pending until the acceptance.
  a_store_error_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_store_error || (chk_store_reports.size() != 0 &&
      rq_pending[chk_store_reports[0]] &&
      rdq_iss.u_rq.rq_st_fill_index == chk_store_reports[0]));

  logic                    chk_store_marked_q;
  logic [RDQ_RQ_IDX_W-1:0] chk_store_marked_index_q;

  always @(posedge clk) begin
    chk_store_marked_q       <= rst_n && chk_store_error && !rq_store_fill;
    chk_store_marked_index_q <= rdq_iss.u_rq.rq_st_fill_index;
  end

  a_store_error_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_store_marked_q || rq_pending[chk_store_marked_index_q]);

  // The placeholder of an early commit holds only the tag until it is filled.
  a_early_report :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_early_commit || rdq_iss.u_rq.rq_in[CHK_RETIRE_W-RDQ_TAG_W-1:0] == '0);

  a_div_fill_pending :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !rq_fill || rq_pending[rq_fill_index]);

  // Only a complete report enters the retire output register.
  a_retire_complete :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !rdq_iss.u_rq.rq_pop || !rq_pending[rdq_iss.u_rq.rq_head_q]);

  // A complete report at the queue head is offered in the next cycle when
  // the output register is empty or being taken.
  a_retire_flow :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rq_count != '0 && !rq_pending[rdq_iss.u_rq.rq_head_q] && (!retire_valid || retire_ready)
      |=> retire_valid);

  // Commit is refused exactly when 64 reports are held, the one offered
  // included.
  a_rq_capacity :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rq_full == (rq_count + CHK_RQ_CNT_W'(retire_valid) == CHK_RQ_CNT_W'(RDQ_RQ_DEPTH)));

  a_store_commit_space :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !(st_commit && rq_full));

  // --------------------------------------------------------------------------
  // Memory queues
  // --------------------------------------------------------------------------
  a_ld_alloc_space :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !(ld_alloc && lq_full));

  a_st_alloc_space :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !(st_alloc && sq_full));

  a_mem_alloc_trap :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !((ld_alloc || st_alloc) && trap_take));

  a_ld_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !ld_alloc || (ld_size != 2'd3 && (ld_addr & ((RDQ_ADDR_W'(4) << ld_size) - 1'b1)) == '0));

  a_st_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !st_alloc || (st_size != 2'd3 && (st_addr & ((RDQ_ADDR_W'(4) << st_size) - 1'b1)) == '0));

  // ==========================================================================
  // Ordering, ownership and progress
  // ==========================================================================
  // The formal harness dv/formal/rdq_iss_fv.sv proves the same properties.
  // Nets without a checker port are reached upward through rdq_iss, the
  // module this checker is bound into.
  localparam integer CHK_SEQ_W = RDQ_CB_IDX_W + 1;
  localparam integer CHK_AGE_W = 4;
  localparam integer CHK_RSEQ_W = RDQ_RQ_IDX_W + 1;
  // The issue queue entry ends with the two parity bits of the host field.
  localparam integer CHK_IQ_W = RDQ_OPC_W + RDQ_FMT_W + RDQ_RM_W + 4 * RDQ_REG_W + RDQ_TAG_W +
      RDQ_HOST_W + 2;

  wire                    chk_rq_pop = retire_valid && retire_ready;
  wire                    chk_head_ready = cb_valid[cb_head] && cb_done[cb_head];
  wire                    chk_early_busy = rdq_iss.div_early;
  wire [   RDQ_TAG_W-1:0] chk_alloc_tag = rdq_iss.iq_tag;
  wire [   RDQ_TAG_W-1:0] chk_commit_tag = rdq_iss.cb_head_tag;
  wire [RDQ_CB_DEPTH-1:0] chk_head_onehot = rdq_iss.u_cb.cb_head_onehot_q;
  wire [    CHK_IQ_W-1:0] chk_iq_in = rdq_iss.u_iq.iq_in;
  wire [    CHK_IQ_W-1:0] chk_iq_head = rdq_iss.u_iq.iq_head_q;
  wire [    CHK_IQ_W-1:0] chk_iq_second = rdq_iss.u_iq.iq_second_q;
  wire [CHK_RETIRE_W-1:0] chk_rq_in = rdq_iss.u_rq.rq_in;
  wire [RDQ_RQ_IDX_W-1:0] chk_rq_head = rdq_iss.u_rq.rq_head_q;
  wire [RDQ_RQ_IDX_W-1:0] chk_rq_tail = rdq_iss.u_rq.rq_tail_q;
  wire                    chk_sb_set = rdq_iss.u_sb.sb_set;
  wire                    chk_sb_clear = rdq_iss.u_sb.sb_clear;
  wire [   RDQ_REG_W-1:0] chk_sb_set_reg = rdq_iss.u_sb.sb_set_reg;
  wire [   RDQ_REG_W-1:0] chk_sb_clear_reg = rdq_iss.u_sb.sb_clear_reg;
  wire [RDQ_CB_IDX_W-1:0] chk_sb_set_index = rdq_iss.u_sb.sb_set_index;

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  logic [   CHK_SEQ_W-1:0] chk_alloc_seq;
  logic [   CHK_SEQ_W-1:0] chk_commit_seq;
  logic [   CHK_SEQ_W-1:0] chk_entry_seq        [RDQ_CB_DEPTH];
  logic [   RDQ_TAG_W-1:0] chk_entry_tag        [RDQ_CB_DEPTH];
  logic [   CHK_AGE_W-1:0] chk_entry_age        [RDQ_CB_DEPTH];
  logic [RDQ_CB_DEPTH-1:0] chk_entry_pipe;
  logic [RDQ_CB_DEPTH-1:0] chk_discarded;
  logic                    chk_trap_q;
  logic                    chk_commit_q;
  logic [RDQ_CB_IDX_W-1:0] chk_commit_index_q;
  logic                    chk_race_q;
  logic [   RDQ_REG_W-1:0] chk_race_reg_q;
  logic [RDQ_CB_IDX_W-1:0] chk_race_index_q;
  logic [    CHK_IQ_W-1:0] chk_iq_model         [2];
  logic [  CHK_RSEQ_W-1:0] chk_push_seq;
  logic [  CHK_RSEQ_W-1:0] chk_take_seq;
  logic [CHK_RETIRE_W-1:0] chk_reports          [2**CHK_RSEQ_W];
  logic [  CHK_RSEQ_W-1:0] chk_index_seq        [RDQ_RQ_DEPTH];
  logic                    chk_report_any;
  logic [CHK_RETIRE_W-1:0] chk_report_head;

  // Buffer order, discarded entries and entry age
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_alloc_seq  <= '0;
      chk_commit_seq <= '0;
      chk_discarded  <= '0;
    end else begin
      if (cb_alloc) begin
        chk_alloc_seq          <= chk_alloc_seq + 1'b1;
        chk_entry_seq[cb_tail] <= chk_alloc_seq;
        chk_entry_tag[cb_tail] <= chk_alloc_tag;
        chk_discarded[cb_tail] <= 1'b0;
        chk_entry_pipe[cb_tail] <= pipe_alloc;
      end
      if (trap_take) begin
        chk_commit_seq <= chk_alloc_seq;
        chk_discarded  <= cb_valid & ~(RDQ_CB_DEPTH'(1) << cb_head);
      end else if (cb_commit) begin
        chk_commit_seq <= chk_commit_seq + 1'b1;
      end
    end

    for (int slot = 0; slot < RDQ_CB_DEPTH; slot++) begin
      if (cb_alloc && cb_tail == RDQ_CB_IDX_W'(slot)) begin
        chk_entry_age[slot] <= '0;
      end else if (chk_entry_age[slot] != '1) begin
        chk_entry_age[slot] <= chk_entry_age[slot] + 1'b1;
      end
    end

    chk_trap_q         <= rst_n && trap_take;
    chk_commit_q       <= rst_n && cb_commit;
    chk_commit_index_q <= cb_head;
    chk_race_q         <= rst_n && chk_sb_set && chk_sb_clear &&
        chk_sb_set_reg == chk_sb_clear_reg;
    chk_race_reg_q     <= chk_sb_set_reg;
    chk_race_index_q   <= chk_sb_set_index;
  end

  // Place of a push, below the count after this cycle's pop
  wire chk_iq_place = iq_count[0] ^ iq_pop;

  // Issue queue of two entries
  always @(posedge clk) begin
    if (iq_pop) begin
      chk_iq_model[0] <= chk_iq_model[1];
    end
    if (iq_push) begin
      chk_iq_model[chk_iq_place] <= chk_iq_in;
    end
  end

  // Reports held, numbered in push order. A report in the output register
  // has left its entry, which a younger report may take, so the divide's
  // flags go to the youngest report pushed to the filled index.
  always @(posedge clk) begin
    if (!rst_n) begin
      chk_push_seq <= '0;
      chk_take_seq <= '0;
    end else begin
      if (rq_push) begin
        chk_push_seq <= chk_push_seq + 1'b1;
      end
      if (chk_rq_pop) begin
        chk_take_seq <= chk_take_seq + 1'b1;
      end
    end
    if (rq_push) begin
      chk_reports[chk_push_seq]  <= chk_rq_in;
      chk_index_seq[chk_rq_tail] <= chk_push_seq;
    end
    if (rq_fill && chk_div_mask != '0) begin
      chk_reports[chk_index_seq[rq_fill_index]][CHK_FLAGS_LO+RDQ_FLAG_W-1:0] <= {
        RDQ_FLAG_W'(0), 1'b1, RDQ_CAUSE_CHK, RDQ_HOST_W'(chk_div_mask)
      };
    end else if (rq_fill) begin
      chk_reports[chk_index_seq[rq_fill_index]][CHK_FLAGS_LO+:RDQ_FLAG_W] <= rq_fill_flags;
    end
    if (chk_store_error) begin
      chk_reports[chk_index_seq[rdq_iss.u_rq.rq_st_fill_index]][CHK_FLAGS_LO+RDQ_FLAG_W-1:0] <= {
        RDQ_FLAG_W'(0), 1'b1, RDQ_CAUSE_CHK, RDQ_HOST_W'(RDQ_CHK_W'(1) << RDQ_CHK_STORE)
      };
    end
  end

  always_comb begin
    chk_report_any  = chk_push_seq != chk_take_seq;
    chk_report_head = chk_reports[chk_take_seq];
  end

  // --------------------------------------------------------------------------
  // Completion buffer order and traps
  // --------------------------------------------------------------------------
  a_cb_head_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_head_onehot == RDQ_CB_DEPTH'(1) << cb_head);

  a_cb_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !cb_commit || chk_entry_seq[cb_head] == chk_commit_seq);

  a_cb_seq_count :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_alloc_seq - chk_commit_seq == cb_count);

  a_cb_commit_frees :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_commit_q || !cb_valid[chk_commit_index_q]);

  a_cb_commit_tag :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !cb_commit || chk_commit_tag == chk_entry_tag[cb_head]);

  a_cb_no_alloc_at_trap :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !(cb_alloc && trap_take));

  a_cb_trap_empties :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_trap_q || (cb_count == '0 && cb_valid == '0 && cb_head == cb_tail));

  a_cb_no_discarded_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !cb_commit || !chk_discarded[cb_head]);

  // --------------------------------------------------------------------------
  // Scoreboard ownership
  // --------------------------------------------------------------------------
  a_sb_issue_wins :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_race_q || (sb_pending[chk_race_reg_q] &&
      sb_producers[chk_race_reg_q*RDQ_CB_IDX_W+:RDQ_CB_IDX_W] == chk_race_index_q));

  genvar owner;
  generate
    for (owner = 0; owner < RDQ_CB_DEPTH; owner++) begin : gen_owner
      wire [   RDQ_REG_W-1:0] dst = cb_dst[owner*RDQ_REG_W+:RDQ_REG_W];
      wire [RDQ_CB_IDX_W-1:0] producer = sb_producers[dst*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];
      wire [RDQ_CB_IDX_W-1:0] place = RDQ_CB_IDX_W'(owner) - cb_head;
      wire [RDQ_CB_IDX_W-1:0] producer_place = producer - cb_head;
      wire                    writer = cb_valid[owner] && cb_write_reg[owner];

      a_sb_writer_pending :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          !writer || sb_pending[dst]);

      // The named producer is the youngest valid writer.
      a_sb_youngest :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          !writer || producer == RDQ_CB_IDX_W'(owner) || place < producer_place);

      // Entries of pipeline operations are done at allocation or by E8.
      a_cb_pipe_done :
      assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
          !cb_valid[owner] || cb_done[owner] || !chk_entry_pipe[owner] ||
          chk_entry_age[owner] < CHK_AGE_W'(RDQ_LAT_PIPE));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Progress
  // --------------------------------------------------------------------------
  // A done head commits at once, or in the cycle after a report is taken
  // from a full report queue.
  a_commit_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_head_ready && !cb_commit && chk_rq_pop && !chk_early_busy |=>
      !chk_head_ready || cb_commit || chk_early_busy);

  // --------------------------------------------------------------------------
  // Queue contents in order
  // --------------------------------------------------------------------------
  a_iq_head_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      iq_count == '0 || chk_iq_head == chk_iq_model[0]);

  a_iq_second_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      iq_count != CHK_IQ_CNT_W'(2) || chk_iq_second == chk_iq_model[1]);

  a_rq_tail :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      chk_rq_tail == RDQ_RQ_IDX_W'(chk_rq_head + rq_count));

  a_rq_report_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_rq_pop || (chk_report_any && retire_fields == chk_report_head));

  // ==========================================================================
  // Parity and residue errors
  // ==========================================================================
  // Each property is one expression, so that the formal harness can take it
  // as written.
  localparam integer CHK_STAGES = RDQ_LAT_PIPE;

  wire [CHK_STAGES-1:0] chk_ctl_valid = rdq_iss.u_ctl.ctl_valid_q;
  wire [CHK_STAGES-1:0] chk_ctl_div = rdq_iss.u_ctl.ctl_div_q;
  wire [3:0] chk_record_live = {
    rdq_iss.u_slot.gen_record[3].live_q,
    rdq_iss.u_slot.gen_record[2].live_q,
    rdq_iss.u_slot.gen_record[1].live_q,
    rdq_iss.u_slot.gen_record[0].live_q
  };

  // --------------------------------------------------------------------------
  // Words read in E1
  // --------------------------------------------------------------------------
  // The word table of the operand check, written from the specification.
  function automatic logic [RDQ_PAR_W-1:0] chk_format_words(input logic [RDQ_FMT_W-1:0] format);
    case (format)
      RDQ_FMT_D32: chk_format_words = 4'b0001;
      RDQ_FMT_D64, RDQ_FMT_B64: chk_format_words = 4'b0011;
      default: chk_format_words = 4'b1111;
    endcase
  endfunction

  function automatic logic [3*RDQ_PAR_W-1:0] chk_words(input logic [RDQ_OPC_W-1:0] opcode,
                                                       input logic [RDQ_FMT_W-1:0] format);
    logic [RDQ_PAR_W-1:0] words;
    words = chk_format_words(format);
    case (opcode)
      RDQ_OP_ADD, RDQ_OP_SUB, RDQ_OP_CMPQ, RDQ_OP_CMPS, RDQ_OP_MIN, RDQ_OP_MAX, RDQ_OP_QUANT,
          RDQ_OP_SAMEQ, RDQ_OP_CPSGN, RDQ_OP_MUL, RDQ_OP_DIV:
      chk_words = {4'b0000, words, words};
      RDQ_OP_FMA: chk_words = {words, words, words};
      RDQ_OP_RINT, RDQ_OP_RINTX, RDQ_OP_SCALEB, RDQ_OP_LOGB, RDQ_OP_CLASS, RDQ_OP_NEG, RDQ_OP_ABS,
          RDQ_OP_SQRT, RDQ_OP_CVTW, RDQ_OP_CVTN, RDQ_OP_CVTFS, RDQ_OP_CVTFU, RDQ_OP_CVTD32,
          RDQ_OP_CVTD64, RDQ_OP_CVTD128, RDQ_OP_CVTB64, RDQ_OP_CVTB128, RDQ_OP_ST:
      chk_words = {8'h00, words};
      RDQ_OP_MVHL, RDQ_OP_MVRH: chk_words = {8'h00, 4'b1100};
      RDQ_OP_MVHH, RDQ_OP_MVRL: chk_words = {8'h00, 4'b0011};
      default: chk_words = '0;
    endcase
  endfunction

  wire [3*RDQ_PAR_W-1:0] chk_words_is = rdq_iss.dec_trap_ill ? '0 : chk_words(
      chk_opcode_is, chk_format_is
  );
  logic [3*RDQ_PAR_W-1:0] chk_words_e1;
  logic [RDQ_CB_DEPTH-1:0] chk_entry_checked;

  always @(posedge clk) begin
    if (cb_alloc) begin
      chk_words_e1 <= chk_words_is;
      chk_entry_checked[cb_tail] <= chk_words_is != '0;
    end
  end

  wire [3*RDQ_PAR_W-1:0] chk_words_dut = {
    rdq_iss.u_is.iss_words2_e1, rdq_iss.u_is.iss_words1_e1, rdq_iss.u_is.iss_words0_e1
  };

  a_par_e1_words :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !rdq_iss.iss_valid_e1 || chk_words_dut == chk_words_e1);

  // The E1 result written in E2, formed again from the E1 flops
  wire [CHK_PMASK_W-1:0] chk_fail_e1 = {
    ((chk_parity(rdq_iss.iss_src2_e1) ^ rdq_iss.u_is.iss_par2_e1) & chk_words_e1[8+:4]) != '0,
    ((chk_parity(rdq_iss.iss_src1_e1) ^ rdq_iss.u_is.iss_par1_e1) & chk_words_e1[4+:4]) != '0,
    ((chk_parity(rdq_iss.iss_src0_e1) ^ rdq_iss.u_is.iss_par0_e1) & chk_words_e1[0+:4]) != '0
  };
  logic [CHK_PMASK_W-1:0] chk_fail_e2;

  always @(posedge clk) begin
    chk_fail_e2 <= chk_fail_e1;
  end

  a_par_e2_write :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !rdq_iss.iss_valid_e2 || (rdq_iss.u_cb.cb_e1_write && rdq_iss.u_cb.cb_e1_psrc == chk_fail_e2));

  // --------------------------------------------------------------------------
  // Precise errors
  // --------------------------------------------------------------------------
  // An entry with an error writes no register, no store and no control
  // register, and leaves the sticky flags alone.
  a_err_no_write :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(chk_head_error && (rdq_iss.rf_wen0 || st_commit || rdq_iss.iss_retire_cm ||
      rdq_iss.u_cr.cr_write)));

  a_err_report :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(rq_push && chk_head_error) ||
      chk_rq_in[CHK_RETIRE_W-RDQ_TAG_W-1:0] == chk_error_report);

  a_err_traps :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(cb_commit && chk_head_error) || trap_take);

  // An early commit waits until the E1 result has joined the entry, two
  // cycles after allocation, and a parity error there makes it trap.
  a_early_after_e1 :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !rdq_iss.iss_early_cm || !chk_entry_checked[cb_head] || chk_entry_age[cb_head] >= 2);

  a_early_no_error :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !rdq_iss.iss_early_cm || chk_head_pmask == '0);

  // --------------------------------------------------------------------------
  // Deferred errors
  // --------------------------------------------------------------------------
  logic chk_defer_q;

  always @(posedge clk) begin
    chk_defer_q <= rst_n && chk_defer;
  end

  a_defer_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_defer || (!cb_commit && !rq_push && !rdq_iss.rf_wen0 && !st_commit &&
      !rdq_iss.iss_retire_cm && !rdq_iss.u_cr.cr_write));

  // A failing divide adds no sticky flag, and nothing commits beside it.
  a_defer_div_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_div_error || !rdq_iss.u_cr.cr_sticky);

  a_defer_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_defer || (trap_take && rdq_iss.iss_flush));

  a_defer_cancel :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(chk_defer && rdq_iss.u_div.div_live_q && !div_early) || rdq_iss.iss_div_cancel);

  // In the next cycle only an early-committed divide is left in flight.
  a_defer_discards :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_defer_q || (cb_count == '0 && iq_count == '0 && trap_pending &&
      (chk_ctl_valid & ~(chk_ctl_div & {CHK_STAGES{div_early}})) == '0 &&
      chk_record_live[2:0] == '0 && (!chk_record_live[3] || div_early)));

  // The failing divide still writes its register, with inverted parity.
  a_defer_div_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !rdq_iss.rf_wen1 ||
      rdq_iss.rf_wpar1 == (chk_parity(rdq_iss.rf_wdata1) ^ {RDQ_PAR_W{chk_div_error}}));

  a_commit_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(rdq_iss.rf_wen0 || st_commit) ||
      (rdq_iss.rf_wpar0 == chk_head_par && rdq_iss.iss_st_par == chk_head_par));

`ifndef RDQ_FAULT_RUN
  // --------------------------------------------------------------------------
  // No false alarm
  // --------------------------------------------------------------------------
  // Without an injected fault every parity agrees and every check passes.
  a_no_e1_error :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !rdq_iss.iss_valid_e2 || chk_fail_e2 == '0);

  a_no_entry_error :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_head_error);

  a_no_deferred_error :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !chk_defer);

  a_no_error_report :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(retire_valid && retire_fields[CHK_FLAGS_LO-1] &&
      (retire_fields[RDQ_HOST_W+:RDQ_CAUSE_W] == RDQ_CAUSE_PAR ||
      retire_fields[RDQ_HOST_W+:RDQ_CAUSE_W] == RDQ_CAUSE_CHK)));
`endif

endmodule
