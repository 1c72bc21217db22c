// ============================================================================
// rdq_iss_fv.sv : formal harness of the issue unit
// ============================================================================

// A consumer reads the entry that the scoreboard names, so the parity proofs
// need the scoreboard invariants. The buffer run, whose commit rule rests on
// the parity proofs, therefore takes both sections too.
`ifdef FV_CB
`define FV_SB_STATE
`endif
`ifdef FV_SB
`define FV_SB_STATE
`endif

module rdq_iss_fv (
    clk,
    rst_n,
    issue_valid,
    issue_opcode,
    issue_format,
    issue_rm,
    issue_src0,
    issue_src1,
    issue_src2,
    issue_dst,
    issue_tag,
    issue_host,
    retire_ready,
    trap_ack,
    rf_rdata0,
    rf_rdata1,
    rf_rdata2,
    pak_data_e8,
    pak_flags_e8,
    div_ec_valid,
    div_ec_ok,
    rf_lq_full,
    rf_sq_full,
    rf_st_accept,
    ldq_wb_valid,
    ldq_wb_index,
    ldq_wb_data,
    ldq_wb_error,
    watch_cb,
    watch_rq
);

  `include "rdq_defs.vh"

  input logic clk;
  input logic rst_n;

  // Issue port
  input logic issue_valid;
  input logic [RDQ_OPC_W-1:0] issue_opcode;
  input logic [RDQ_FMT_W-1:0] issue_format;
  input logic [RDQ_RM_W-1:0] issue_rm;
  input logic [RDQ_REG_W-1:0] issue_src0;
  input logic [RDQ_REG_W-1:0] issue_src1;
  input logic [RDQ_REG_W-1:0] issue_src2;
  input logic [RDQ_REG_W-1:0] issue_dst;
  input logic [RDQ_TAG_W-1:0] issue_tag;
  input logic [RDQ_HOST_W-1:0] issue_host;

  // Retire port
  input logic retire_ready;
  input logic trap_ack;

  // Register file and pipeline results
  input logic [RDQ_DATA_W-1:0] rf_rdata0;
  input logic [RDQ_DATA_W-1:0] rf_rdata1;
  input logic [RDQ_DATA_W-1:0] rf_rdata2;
  input logic [RDQ_DATA_W-1:0] pak_data_e8;
  input logic [RDQ_FLAG_W-1:0] pak_flags_e8;

  // Divide engine, memory queues and load return
  input logic div_ec_valid;
  input logic div_ec_ok;
  input logic rf_lq_full;
  input logic rf_sq_full;
  input logic rf_st_accept;
  input logic ldq_wb_valid;
  input logic [RDQ_CB_IDX_W-1:0] ldq_wb_index;
  input logic [RDQ_DATA_W-1:0] ldq_wb_data;
  input logic ldq_wb_error;

  // Choice of the watched allocation and report
  input logic watch_cb;
  input logic watch_rq;

  localparam integer CB_CNT_W = RDQ_CB_IDX_W + 1;
  localparam integer RQ_CNT_W = RDQ_RQ_IDX_W + 1;
  localparam integer SEQ_W = RDQ_CB_IDX_W + 1;
  localparam integer AGE_W = 4;
  localparam integer IQ_W = RDQ_OPC_W + RDQ_FMT_W + RDQ_RM_W + 4 * RDQ_REG_W + RDQ_TAG_W +
      RDQ_HOST_W + 2;
  localparam integer RQ_W = RDQ_TAG_W + RDQ_FLAG_W + 1 + RDQ_CAUSE_W + RDQ_HOST_W;

  // --------------------------------------------------------------------------
  // Issue unit
  // --------------------------------------------------------------------------
  logic                   issue_ready;
  logic                   retire_valid;
  logic [  RDQ_TAG_W-1:0] retire_tag;
  logic [ RDQ_FLAG_W-1:0] retire_flags;
  logic                   retire_trap;
  logic [RDQ_CAUSE_W-1:0] retire_cause;
  logic [ RDQ_HOST_W-1:0] retire_host;

  // --------------------------------------------------------------------------
  // Parity and checks
  // --------------------------------------------------------------------------
  // Parity is formed from the data as the register file and load queue form
  // it, and no residue or store check fails, so no error trap is taken.
  function automatic [RDQ_PAR_W-1:0] parity_of(input [RDQ_DATA_W-1:0] value);
    for (int word = 0; word < RDQ_PAR_W; word++) begin
      parity_of[word] = ^value[word*RDQ_WORD_W+:RDQ_WORD_W];
    end
  endfunction

  wire [RDQ_PAR_W-1:0] rf_rpar0 = parity_of(rf_rdata0);
  wire [RDQ_PAR_W-1:0] rf_rpar1 = parity_of(rf_rdata1);
  wire [RDQ_PAR_W-1:0] rf_rpar2 = parity_of(rf_rdata2);
  wire [RDQ_PAR_W-1:0] ldq_wb_par = parity_of(ldq_wb_data);
  wire rf_st_error = 1'b0;
  wire [RDQ_CHK_W-1:0] eng_chk_e6 = '0;
  wire add_chk_e8 = 1'b0;

  rdq_iss u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .issue_valid         (issue_valid),
      .issue_ready         (issue_ready),
      .issue_opcode        (issue_opcode),
      .issue_format        (issue_format),
      .issue_rm            (issue_rm),
      .issue_src0          (issue_src0),
      .issue_src1          (issue_src1),
      .issue_src2          (issue_src2),
      .issue_dst           (issue_dst),
      .issue_tag           (issue_tag),
      .issue_host          (issue_host),
      .retire_valid        (retire_valid),
      .retire_ready        (retire_ready),
      .retire_tag          (retire_tag),
      .retire_flags        (retire_flags),
      .retire_trap         (retire_trap),
      .retire_cause        (retire_cause),
      .retire_host         (retire_host),
      .trap_ack            (trap_ack),
      .rf_raddr0           (),
      .rf_raddr1           (),
      .rf_raddr2           (),
      .rf_rdata0           (rf_rdata0),
      .rf_rdata1           (rf_rdata1),
      .rf_rdata2           (rf_rdata2),
      .rf_rpar0            (rf_rpar0),
      .rf_rpar1            (rf_rpar1),
      .rf_rpar2            (rf_rpar2),
      .rf_wen0             (),
      .rf_waddr0           (),
      .rf_wdata0           (),
      .rf_wpar0            (),
      .rf_wen1             (),
      .rf_waddr1           (),
      .rf_wdata1           (),
      .rf_wpar1            (),
      .iss_valid_e1        (),
      .iss_valid_e2        (),
      .iss_valid_e3        (),
      .iss_valid_e4        (),
      .iss_valid_e5        (),
      .iss_valid_e6        (),
      .iss_valid_e7        (),
      .iss_valid_e8        (),
      .iss_opcode_e1       (),
      .iss_opcode_e2       (),
      .iss_opcode_e3       (),
      .iss_opcode_e4       (),
      .iss_opcode_e5       (),
      .iss_opcode_e6       (),
      .iss_opcode_e7       (),
      .iss_opcode_e8       (),
      .iss_format_e1       (),
      .iss_format_e2       (),
      .iss_format_e3       (),
      .iss_format_e4       (),
      .iss_format_e5       (),
      .iss_format_e6       (),
      .iss_format_e7       (),
      .iss_format_e8       (),
      .iss_rm_e1           (),
      .iss_rm_e2           (),
      .iss_rm_e3           (),
      .iss_rm_e4           (),
      .iss_rm_e5           (),
      .iss_rm_e6           (),
      .iss_rm_e7           (),
      .iss_rm_e8           (),
      .iss_src0_e1         (),
      .iss_src1_e1         (),
      .iss_src2_e1         (),
      .iss_host_e1         (),
      .iss_host_e2         (),
      .pak_data_e8         (pak_data_e8),
      .pak_flags_e8        (pak_flags_e8),
      .eng_chk_e6          (eng_chk_e6),
      .add_chk_e8          (add_chk_e8),
      .iss_flush           (),
      .iss_div_cancel      (),
      .iss_trap_enables    (),
      .div_ec_valid        (div_ec_valid),
      .div_ec_ok           (div_ec_ok),
      .iss_ld_alloc        (),
      .iss_ld_index        (),
      .iss_ld_addr         (),
      .iss_ld_size         (),
      .iss_st_alloc        (),
      .iss_st_addr         (),
      .iss_st_size         (),
      .iss_st_commit       (),
      .iss_st_data         (),
      .iss_st_par          (),
      .rf_lq_full          (rf_lq_full),
      .rf_sq_full          (rf_sq_full),
      .rf_st_accept        (rf_st_accept),
      .rf_st_error         (rf_st_error),
      .ldq_wb_valid        (ldq_wb_valid),
      .ldq_wb_index        (ldq_wb_index),
      .ldq_wb_data         (ldq_wb_data),
      .ldq_wb_error        (ldq_wb_error),
      .ldq_wb_par          (ldq_wb_par),
      .iss_obs_is_fire     (),
      .iss_obs_is_tag      (),
      .iss_obs_wb_fire     (),
      .iss_obs_wb_tag      (),
      .iss_obs_dwb_fire    (),
      .iss_obs_dwb_tag     (),
      .iss_obs_lwb_fire    (),
      .iss_obs_lwb_tag     (),
      .iss_obs_stall_struct()
  );

  // --------------------------------------------------------------------------
  // Internal nets
  // --------------------------------------------------------------------------
  wire alloc = u_dut.iss_fire_is;
  wire commit = u_dut.iss_commit_cm;
  wire trap = u_dut.iss_flush_cm;
  wire [RDQ_CB_DEPTH-1:0] cb_valid = u_dut.u_cb.cb_valid;
  wire [RDQ_CB_DEPTH-1:0] cb_done = u_dut.u_cb.cb_done;
  wire [RDQ_CB_IDX_W-1:0] cb_head = u_dut.u_cb.cb_head_q;
  wire [RDQ_CB_DEPTH-1:0] cb_head_onehot = u_dut.u_cb.cb_head_onehot_q;
  wire [RDQ_CB_IDX_W-1:0] cb_tail = u_dut.u_cb.cb_tail_q;
  wire [CB_CNT_W-1:0] cb_count = u_dut.u_cb.cb_count_q;
  wire [RDQ_CB_DEPTH-1:0] cb_write_reg = u_dut.u_cb.cb_write_reg_all;
  wire [RDQ_CB_DEPTH*RDQ_REG_W-1:0] cb_dst = u_dut.u_cb.cb_dst_all;
  wire [RDQ_CB_DEPTH*RDQ_TAG_W-1:0] cb_tag = u_dut.u_cb.cb_tag_all;
  wire [RDQ_NREG-1:0] sb_pending = u_dut.u_sb.sb_pending;
  wire [RDQ_NREG*RDQ_CB_IDX_W-1:0] sb_producers = u_dut.u_sb.sb_producers;
  wire [RDQ_LAT_PIPE-1:0] ctl_valid = u_dut.u_ctl.ctl_valid_q;
  wire [RDQ_LAT_PIPE*RDQ_CB_IDX_W-1:0] ctl_index = u_dut.u_ctl.ctl_index_q;
  wire [1:0] iq_count = u_dut.u_iq.iq_count_q;
  wire [IQ_W-1:0] iq_head = u_dut.u_iq.iq_head_q;
  wire [IQ_W-1:0] iq_second = u_dut.u_iq.iq_second_q;
  wire [RQ_CNT_W-1:0] rq_count = u_dut.u_rq.rq_count_q;
  wire [RDQ_RQ_IDX_W-1:0] rq_head = u_dut.u_rq.rq_head_q;
  wire [RDQ_RQ_IDX_W-1:0] rq_tail = u_dut.u_rq.rq_tail_q;
  wire [RDQ_RQ_DEPTH*RQ_W-1:0] rq_all = u_dut.u_rq.rq_all;
  wire [RQ_W-1:0] rq_in = u_dut.u_rq.rq_in;
  wire rq_out_valid = u_dut.u_rq.rq_out_valid_q;
  wire [RQ_W-1:0] rq_out = u_dut.u_rq.rq_out_q;
  wire [RQ_CNT_W-1:0] rq_held = rq_count + RQ_CNT_W'(rq_out_valid);

  wire iq_push = issue_valid && issue_ready;
  wire rq_pop = retire_valid && retire_ready;
  wire [RQ_W-1:0] retire_fields = {
    retire_tag, retire_flags, retire_trap, retire_cause, retire_host
  };
  wire [IQ_W-1:0] issue_fields = {
    issue_opcode,
    issue_format,
    issue_rm,
    issue_src0,
    issue_src1,
    issue_src2,
    issue_dst,
    issue_tag,
    issue_host,
    parity_of({64'h0, issue_host})[1:0]
  };

  // Age of an entry, in places behind the head
  function automatic [RDQ_CB_IDX_W-1:0] age_of(input [RDQ_CB_IDX_W-1:0] index);
    age_of = index - cb_head;
  endfunction

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // Reset is applied in the first cycle only. The operation in IS is never an
  // engine operation, a load or a store, so the divide decision, the load
  // return and the store acceptance stay idle. The slot and report harnesses
  // cover those blocks. The constraint also holds while IS is empty, because
  // the control line samples the engine bit of the IS fields in every cycle.
  // The queue full inputs are left free as stall sources.
  logic started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  always @(*) begin
    assume (rst_n == started);
    assume (!(u_dut.dec_engine || u_dut.dec_load || u_dut.dec_store));
    assume (!div_ec_valid);
    assume (!ldq_wb_valid);
    assume (!rf_st_accept);
  end

  // --------------------------------------------------------------------------
  // Engine and placeholder state
  // --------------------------------------------------------------------------
  // Without engine, load or store traffic this state stays idle. The
  // assertions hold that for the induction, so that it never starts from a
  // divide, a slot record or a placeholder that no issue could have made.
  always @(posedge clk) begin
    if (rst_n) begin
      assert (u_dut.u_slot.slot_valid == '0);
      assert (u_dut.u_slot.slot_bmul_gap_q == '0);
      assert (u_dut.u_slot.slot_div_left_q == '0);
      assert (!u_dut.u_div.div_live_q && !u_dut.u_div.div_early_q && !u_dut.u_div.div_write_q);
      assert (u_dut.u_ctl.ctl_engine_q == '0 && u_dut.u_ctl.ctl_div_q == '0);
      assert (u_dut.u_cb.cb_early_all == '0 && u_dut.u_cb.cb_div_all == '0);
      assert (u_dut.u_cb.cb_store_all == '0);
      assert (u_dut.u_sb.sb_div == '0);
      assert (u_dut.u_rq.rq_pending == '0 && u_dut.u_rq.rq_st_count_q == '0);

      // With no placeholder the head report moves on at once, so an empty
      // output register has at most the report pushed in the last cycle
      // behind it.
      assert (u_dut.u_rq.rq_out_valid_q || u_dut.u_rq.rq_count_q <= 1);
    end
  end

  // --------------------------------------------------------------------------
  // Parity without a fault
  // --------------------------------------------------------------------------
`ifdef FV_SB_STATE
  // Every source of a register value has good parity here, so the parity
  // carried beside every value held in the unit agrees with its data, no
  // check fails and no error trap is taken. An illegal operation is done at
  // allocation and keeps the data of an older occupant, which it never uses.
  wire [RDQ_HOST_W-1:0] iq_head_host = iq_head[2+:RDQ_HOST_W];
  wire [RDQ_HOST_W-1:0] iq_second_host = iq_second[2+:RDQ_HOST_W];

  always @(posedge clk) begin
    if (rst_n) begin
      assert (iq_count <= 2'(RDQ_IQ_DEPTH));
      assert (!issue_ready || iq_count != 2'(RDQ_IQ_DEPTH));
      assert (iq_count == 0 || parity_of({64'h0, iq_head_host})[1:0] == iq_head[1:0]);
      assert (iq_count != 2 || parity_of({64'h0, iq_second_host})[1:0] == iq_second[1:0]);
      assert (!ctl_valid[0] || (parity_of(u_dut.iss_src0_e1) == u_dut.u_is.iss_par0_e1 &&
          parity_of(u_dut.iss_src1_e1) == u_dut.u_is.iss_par1_e1 &&
          parity_of(u_dut.iss_src2_e1) == u_dut.u_is.iss_par2_e1 &&
          parity_of({64'h0, u_dut.iss_host_e1})[1:0] == u_dut.u_is.iss_host_par_e1));
      assert (!ctl_valid[1] || u_dut.u_is.iss_psrc_q == '0);
      assert (u_dut.u_ctl.ctl_chk_e7_q == '0 && u_dut.u_ctl.ctl_chk_e8_q == '0);
    end
  end

  for (genvar stage = 0; stage < RDQ_LAT_PIPE - 1; stage++) begin : gen_pass_parity
    always @(posedge clk) begin
      if (rst_n) begin
        assert (!(ctl_valid[stage+1] && u_dut.u_ctl.ctl_pass_q[stage+1]) ||
            parity_of(u_dut.u_ctl.gen_pass[stage].data_q) == u_dut.u_ctl.gen_pass[stage].par_q);
      end
    end
  end

  for (genvar entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_entry_parity
    always @(posedge clk) begin
      if (rst_n) begin
        assert (!(cb_done[entry] && !u_dut.u_cb.cb_ill_all[entry]) ||
            parity_of(u_dut.u_cb.gen_entry[entry].data_q) == u_dut.u_cb.gen_entry[entry].par_q);
        assert (!(u_dut.u_cb.cb_ill_all[entry] && (cb_write_reg[entry] ||
            u_dut.u_cb.cb_host_result_all[entry])));
        assert (!cb_valid[entry] || (u_dut.u_cb.gen_entry[entry].par_mask_q == '0 &&
            u_dut.u_cb.gen_entry[entry].chk_mask_q == '0));
      end
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Completion buffer shape
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n) begin
      // Valid entries equal tail minus head
      assert (cb_count <= CB_CNT_W'(RDQ_CB_DEPTH));
      assert (cb_tail == RDQ_CB_IDX_W'(cb_head + cb_count));
      assert ($countones(cb_valid) == cb_count);

      // The one-hot head is the decode of the binary head
      assert (cb_head_onehot == RDQ_CB_DEPTH'(1) << cb_head);
    end
  end

  for (genvar entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_shape
    wire [RDQ_CB_IDX_W-1:0] place = RDQ_CB_IDX_W'(entry) - cb_head;

    always @(posedge clk) begin
      if (rst_n) begin
        assert (cb_valid[entry] == (CB_CNT_W'(place) < cb_count));
        assert (!cb_done[entry] || cb_valid[entry]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Completion buffer
  // --------------------------------------------------------------------------
`ifdef FV_CB
  logic [       SEQ_W-1:0] alloc_seq;
  logic [       SEQ_W-1:0] commit_seq;
  logic [       SEQ_W-1:0] entry_seq      [RDQ_CB_DEPTH];
  logic [RDQ_CB_DEPTH-1:0] discarded;
  logic                    trap_q;
  logic                    commit_q;
  logic [RDQ_CB_IDX_W-1:0] commit_index_q;

  // Order model
  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_seq  <= '0;
      commit_seq <= '0;
      discarded  <= '0;
    end else begin
      if (alloc) begin
        alloc_seq          <= alloc_seq + 1'b1;
        entry_seq[cb_tail] <= alloc_seq;
        discarded[cb_tail] <= 1'b0;
      end
      if (trap) begin
        commit_seq <= alloc_seq;
        discarded  <= cb_valid & ~(RDQ_CB_DEPTH'(1) << cb_head);
      end else if (commit) begin
        commit_seq <= commit_seq + 1'b1;
      end
    end
    trap_q         <= rst_n && trap;
    commit_q       <= rst_n && commit;
    commit_index_q <= cb_head;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // Allocation and commit
      assert (!alloc || !cb_valid[cb_tail]);
      assert (!commit || (cb_valid[cb_head] && cb_done[cb_head]));
      assert (!commit || entry_seq[cb_head] == commit_seq);
      assert (!(alloc && trap));
      assert (SEQ_W'(alloc_seq - commit_seq) == SEQ_W'(cb_count));

      // A committed entry is free in the next cycle
      assert (!commit_q || !cb_valid[commit_index_q]);

      // Trap
      assert (!trap_q || (cb_count == 0 && cb_valid == '0 && cb_head == cb_tail));
      assert (!commit || !discarded[cb_head]);
      assert ((discarded & cb_valid) == '0);
    end
  end

  for (genvar entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_cb
    wire [RDQ_CB_IDX_W-1:0] place = RDQ_CB_IDX_W'(entry) - cb_head;

    always @(posedge clk) begin
      if (rst_n) begin
        assert (!cb_valid[entry] || entry_seq[entry] == SEQ_W'(commit_seq + place));
      end
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
`ifdef FV_SB_STATE
  logic                    race_q;
  logic [   RDQ_REG_W-1:0] race_reg_q;
  logic [RDQ_CB_IDX_W-1:0] race_index_q;

  // Issue and commit on one register in one cycle
  wire                 sb_set = u_dut.u_sb.sb_set;
  wire                 sb_clear = u_dut.u_sb.sb_clear;
  wire [RDQ_REG_W-1:0] sb_set_reg = u_dut.u_sb.sb_set_reg;
  wire [RDQ_REG_W-1:0] sb_clear_reg = u_dut.u_sb.sb_clear_reg;

  always @(posedge clk) begin
    race_q       <= rst_n && sb_set && sb_clear && sb_set_reg == sb_clear_reg;
    race_reg_q   <= sb_set_reg;
    race_index_q <= u_dut.u_sb.sb_set_index;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (!race_q || (sb_pending[race_reg_q] &&
          sb_producers[race_reg_q*RDQ_CB_IDX_W+:RDQ_CB_IDX_W] == race_index_q));
    end
  end

  for (genvar entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_sb_entry
    wire [   RDQ_REG_W-1:0] dst = cb_dst[entry*RDQ_REG_W+:RDQ_REG_W];
    wire [RDQ_CB_IDX_W-1:0] producer = sb_producers[dst*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];
    wire                    writer = cb_valid[entry] && cb_write_reg[entry];

    always @(posedge clk) begin
      if (rst_n) begin
        // A valid producer keeps its register pending
        assert (!writer || sb_pending[dst]);

        // and is the named producer or older than it
        assert (!writer || producer == entry || age_of(entry) < age_of(producer));
      end
    end
  end

  for (genvar index = 0; index < RDQ_NREG; index++) begin : gen_sb_reg
    wire [RDQ_CB_IDX_W-1:0] producer = sb_producers[index*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];

    // A pending register names a valid entry that writes it
    always @(posedge clk) begin
      if (rst_n) begin
        assert (!sb_pending[index] || (cb_valid[producer] && cb_write_reg[producer] &&
            cb_dst[producer*RDQ_REG_W+:RDQ_REG_W] == index));
      end
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Progress
  // --------------------------------------------------------------------------
`ifdef FV_PROGRESS
  logic             wait_q;
  logic [AGE_W-1:0] entry_age[RDQ_CB_DEPTH];

  wire              head_ready = cb_valid[cb_head] && cb_done[cb_head];

  // A done head waits at most until a report is taken from a full queue.
  always @(posedge clk) begin
    wait_q <= rst_n && head_ready && !commit && rq_pop;
  end

  always @(posedge clk) begin
    for (int entry = 0; entry < RDQ_CB_DEPTH; entry++) begin
      if (alloc && cb_tail == entry) begin
        entry_age[entry] <= '0;
      end else if (entry_age[entry] != '1) begin
        entry_age[entry] <= entry_age[entry] + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (!(wait_q && head_ready && !commit));
      assert (!wait_q || rq_held != RQ_CNT_W'(RDQ_RQ_DEPTH));
      assert (rq_count <= RQ_CNT_W'(RDQ_RQ_DEPTH));
      assert (rq_held <= RQ_CNT_W'(RDQ_RQ_DEPTH));
    end
  end

  // An entry that is not done at allocation passes the pipeline, so it is
  // done after RDQ_LAT_PIPE cycles.
  for (genvar entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_age
    always @(posedge clk) begin
      if (rst_n) begin
        assert (!cb_valid[entry] || entry_age[entry] < AGE_W'(RDQ_LAT_PIPE) || cb_done[entry]);
      end
    end

    for (genvar stage = 0; stage < RDQ_LAT_PIPE; stage++) begin : gen_stage
      always @(posedge clk) begin
        if (rst_n) begin
          assert (!(cb_valid[entry] && !cb_done[entry] && entry_age[entry] == stage) ||
              (ctl_valid[stage] && ctl_index[stage*RDQ_CB_IDX_W+:RDQ_CB_IDX_W] == entry));
        end
      end
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Issue queue, buffer tags and report queue
  // --------------------------------------------------------------------------
`ifdef FV_QUEUE
  // Issue queue against a reference of two entries
  logic [IQ_W-1:0] iq_model[2];

  wire iq_pop = alloc;

  always @(posedge clk) begin
    if (iq_pop) begin
      iq_model[0] <= iq_model[1];
    end
    if (iq_push) begin
      iq_model[iq_count-iq_pop] <= issue_fields;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (iq_count <= 2'(RDQ_IQ_DEPTH));
      assert (!(iq_push && !iq_pop && iq_count == 2'(RDQ_IQ_DEPTH)));
      assert (!(iq_pop && iq_count == 0));
      assert (iq_count == 0 || iq_head == iq_model[0]);
      assert (iq_count != 2 || iq_second == iq_model[1]);
    end
  end

  // One allocation is watched from issue to commit.
  logic                    cb_watching;
  logic [RDQ_CB_IDX_W-1:0] cb_watch_index;
  logic [   RDQ_TAG_W-1:0] cb_watch_tag;

  always @(posedge clk) begin
    if (!rst_n) begin
      cb_watching <= 1'b0;
    end else if (trap) begin
      cb_watching <= 1'b0;
    end else if (cb_watching && commit && cb_head == cb_watch_index) begin
      cb_watching <= 1'b0;
    end else if (!cb_watching && alloc && watch_cb) begin
      cb_watching    <= 1'b1;
      cb_watch_index <= cb_tail;
      cb_watch_tag   <= u_dut.iq_tag;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (!(cb_watching && commit && cb_head == cb_watch_index) ||
          u_dut.cb_head_tag == cb_watch_tag);
      assert (!cb_watching || (cb_valid[cb_watch_index] &&
          cb_tag[cb_watch_index*RDQ_TAG_W+:RDQ_TAG_W] == cb_watch_tag));
    end
  end

  // One report is watched from push to the retire port.
  logic                    rq_watching;
  logic [    RQ_CNT_W-1:0] rq_watch_ahead;
  logic [RDQ_RQ_IDX_W-1:0] rq_watch_index;
  logic [        RQ_W-1:0] rq_watch_report;

  wire                     rq_push = commit;
  wire                     rq_watch_out = rq_watching && rq_pop && rq_watch_ahead == 0;
  wire                     rq_watch_in_out = rq_watch_ahead == 0 && rq_out_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      rq_watching <= 1'b0;
    end else if (rq_watching) begin
      if (rq_watch_out) begin
        rq_watching <= 1'b0;
      end else if (rq_pop) begin
        rq_watch_ahead <= rq_watch_ahead - 1'b1;
      end
    end else if (rq_push && watch_rq) begin
      rq_watching     <= 1'b1;
      rq_watch_ahead  <= rq_held - RQ_CNT_W'(rq_pop);
      rq_watch_index  <= rq_tail;
      rq_watch_report <= rq_in;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (rq_count <= RQ_CNT_W'(RDQ_RQ_DEPTH));
      assert (rq_held <= RQ_CNT_W'(RDQ_RQ_DEPTH));
      assert (!(rq_push && rq_held == RQ_CNT_W'(RDQ_RQ_DEPTH)));
      assert (!(u_dut.u_rq.rq_pop && rq_count == 0));
      assert (retire_valid == rq_out_valid);
      assert (rq_tail == RDQ_RQ_IDX_W'(rq_head + rq_count));
      assert (!rq_watch_out || retire_fields == rq_watch_report);
      assert (!rq_watching || rq_watch_ahead < rq_held);
      assert (!rq_watching || !rq_watch_in_out || rq_out == rq_watch_report);
      assert (!rq_watching || rq_watch_in_out ||
          rq_watch_index == RDQ_RQ_IDX_W'(rq_head + rq_watch_ahead - rq_out_valid));
      assert (!rq_watching || rq_watch_in_out ||
          rq_all[rq_watch_index*RQ_W+:RQ_W] == rq_watch_report);
    end
  end
`endif

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
`ifdef FV_COVER
  logic trap_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      trap_seen <= 1'b0;
    end else if (trap) begin
      trap_seen <= 1'b1;
    end
  end

  wire [RDQ_CB_IDX_W-1:0] clear_producer =
      sb_producers[u_dut.u_sb.sb_clear_reg*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];

  always @(posedge clk) begin
    if (rst_n) begin
      cover (alloc && commit);
      cover (trap && cb_count >= 3);
      cover (trap && iq_push);
      cover (trap_seen && commit && !trap);
      cover (u_dut.u_sb.sb_set && u_dut.u_sb.sb_clear &&
          u_dut.u_sb.sb_set_reg == u_dut.u_sb.sb_clear_reg);
      cover (u_dut.u_sb.sb_clear && !cb_head_onehot[clear_producer]);
      cover (iq_count == 2'(RDQ_IQ_DEPTH));
      cover (rq_watch_out && rq_count >= 2);
      cover (cb_watching && commit && cb_head == cb_watch_index && cb_watch_index != 0);
    end
  end
`endif

endmodule
