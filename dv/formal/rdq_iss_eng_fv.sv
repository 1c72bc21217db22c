// ============================================================================
// rdq_iss_eng_fv.sv : formal harness of engine, load and store traffic
// ============================================================================

module rdq_iss_eng_fv (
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
    rf_rpar0,
    rf_rpar1,
    rf_rpar2,
    ldq_wb_par,
    rf_st_error,
    eng_chk_e6,
    add_chk_e8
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

  // Parity and check results, free
  input logic [RDQ_PAR_W-1:0] rf_rpar0;
  input logic [RDQ_PAR_W-1:0] rf_rpar1;
  input logic [RDQ_PAR_W-1:0] rf_rpar2;
  input logic [RDQ_PAR_W-1:0] ldq_wb_par;
  input logic rf_st_error;
  input logic [RDQ_CHK_W-1:0] eng_chk_e6;
  input logic add_chk_e8;

  localparam integer CB_CNT_W = RDQ_CB_IDX_W + 1;
  localparam integer RQ_CNT_W = RDQ_RQ_IDX_W + 1;
  localparam integer ST_CNT_W = RDQ_SQ_IDX_W + 1;
  localparam integer SEQ_W = RDQ_CB_IDX_W + 1;
  localparam integer K_W = 6;
  localparam integer LEFT_W = 7;
  localparam integer E4_TO_E8 = 4;
  localparam integer EC_DELAY = 3;
  localparam integer DIV_K_MIN = (RDQ_K_DSQRT16 < RDQ_K_DDIV16) ? RDQ_K_DSQRT16 : RDQ_K_DDIV16;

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
  logic                   rf_wen0;
  logic [  RDQ_REG_W-1:0] rf_waddr0;
  logic                   rf_wen1;
  logic [  RDQ_REG_W-1:0] rf_waddr1;
  logic                   iss_valid_e3;
  logic                   ld_alloc;
  logic                   st_alloc;
  logic                   st_commit;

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
      .rf_wen0             (rf_wen0),
      .rf_waddr0           (rf_waddr0),
      .rf_wdata0           (),
      .rf_wpar0            (),
      .rf_wen1             (rf_wen1),
      .rf_waddr1           (rf_waddr1),
      .rf_wdata1           (),
      .rf_wpar1            (),
      .iss_valid_e1        (),
      .iss_valid_e2        (),
      .iss_valid_e3        (iss_valid_e3),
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
      .iss_ld_alloc        (ld_alloc),
      .iss_ld_index        (),
      .iss_ld_addr         (),
      .iss_ld_size         (),
      .iss_st_alloc        (st_alloc),
      .iss_st_addr         (),
      .iss_st_size         (),
      .iss_st_commit       (st_commit),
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
  // Unit state, through the submodules
  // --------------------------------------------------------------------------
  wire                               alloc = u_dut.u_cb.cb_alloc;
  wire                               commit = u_dut.u_cb.cb_commit;
  wire                               trap = u_dut.u_cb.cb_flush;
  wire  [          RDQ_CB_IDX_W-1:0] cb_tail = u_dut.u_cb.cb_tail;
  wire  [          RDQ_CB_DEPTH-1:0] cb_head_onehot = u_dut.u_cb.cb_head_onehot;
  wire  [          RDQ_CB_IDX_W-1:0] cb_head = u_dut.u_cb.cb_head_q;
  wire  [              CB_CNT_W-1:0] cb_count = u_dut.u_cb.cb_count_q;
  wire  [          RDQ_CB_DEPTH-1:0] cb_valid = u_dut.u_cb.cb_valid;
  wire  [          RDQ_CB_DEPTH-1:0] cb_done = u_dut.u_cb.cb_done;
  wire  [          RDQ_CB_DEPTH-1:0] cb_div = u_dut.u_cb.cb_div_all;
  wire  [          RDQ_CB_DEPTH-1:0] cb_early = u_dut.u_cb.cb_early_all;
  wire  [          RDQ_CB_DEPTH-1:0] cb_write_reg = u_dut.u_cb.cb_write_reg_all;
  wire  [          RDQ_CB_DEPTH-1:0] cb_store = u_dut.u_cb.cb_store_all;
  wire  [RDQ_CB_DEPTH*RDQ_REG_W-1:0] cb_dst = u_dut.u_cb.cb_dst_all;
  wire                               early_commit = u_dut.u_div.div_early_commit;

  wire  [              RDQ_NREG-1:0] sb_pending = u_dut.u_sb.sb_pending;
  wire  [              RDQ_NREG-1:0] sb_div = u_dut.u_sb.sb_div;
  wire  [ RDQ_NREG*RDQ_CB_IDX_W-1:0] sb_producers = u_dut.u_sb.sb_producers;

  wire                               div_issue = u_dut.u_div.div_issue;
  wire                               div_finish = u_dut.u_div.div_finish;
  wire                               div_live = u_dut.u_div.div_live_q;
  wire                               div_early = u_dut.u_div.div_early;
  wire                               div_write_q = u_dut.u_div.div_write_q;
  wire  [             RDQ_REG_W-1:0] div_dst = u_dut.u_div.div_dst;
  wire  [          RDQ_RQ_IDX_W-1:0] div_report = u_dut.u_div.div_report;
  wire  [          RDQ_CB_IDX_W-1:0] div_index = u_dut.u_div.div_index;

  wire  [                   K_W-1:0] engine_k = u_dut.u_slot.slot_k;
  wire  [                       3:0] inject_hit = u_dut.u_slot.slot_inject_hit;
  wire                               slot_inject = u_dut.u_slot.slot_inject;

  wire                               rq_push = u_dut.u_rq.rq_push;
  wire                               rq_push_pending = u_dut.u_rq.rq_push_pending;
  wire                               rq_push_store = u_dut.u_rq.rq_push_store;
  wire  [          RDQ_RQ_IDX_W-1:0] rq_push_index = u_dut.u_rq.rq_push_index;
  wire                               rq_fill = u_dut.u_rq.rq_fill;
  wire  [          RDQ_RQ_IDX_W-1:0] rq_fill_index = u_dut.u_rq.rq_fill_index;
  wire                               rq_store_fill = u_dut.u_rq.rq_store_fill;
  wire  [          RDQ_RQ_DEPTH-1:0] rq_pending = u_dut.u_rq.rq_pending;
  wire  [          RDQ_RQ_IDX_W-1:0] rq_head = u_dut.u_rq.rq_head_q;
  wire  [              RQ_CNT_W-1:0] rq_count = u_dut.u_rq.rq_count_q;
  wire  [          RDQ_RQ_IDX_W-1:0] rq_st_fill_index = u_dut.u_rq.rq_st_fill_index;
  wire  [              ST_CNT_W-1:0] rq_st_count = u_dut.u_rq.rq_st_count_q;

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------
  // Reset is applied in the first cycle only. Every operation may issue.
  logic                              started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  // The divide engine reports its decision three cycles after the divide's
  // IS cycle, unless a trap has cancelled the divide by then.
  logic [EC_DELAY-1:0] ec_due;

  always @(posedge clk) begin
    if (!rst_n || trap) begin
      ec_due <= '0;
    end else begin
      ec_due <= {ec_due[EC_DELAY-2:0], div_issue};
    end
  end

  // A load response comes only for an issued load whose response is still
  // due. A trap discards every outstanding load, so its response is dropped.
  logic [RDQ_CB_DEPTH-1:0] ld_due;

  always @(posedge clk) begin
    if (!rst_n || trap) begin
      ld_due <= '0;
    end else begin
      if (ldq_wb_valid) begin
        ld_due[ldq_wb_index] <= 1'b0;
      end
      if (ld_alloc) begin
        ld_due[cb_tail] <= 1'b1;
      end
    end
  end

  // The store queue holds eight stores, from issue until the L1 accepts
  // them after commit. A trap drops the stores that have not committed.
  logic [ST_CNT_W-1:0] st_open;
  logic [ST_CNT_W-1:0] st_sent;

  always @(posedge clk) begin
    if (!rst_n) begin
      st_open <= '0;
      st_sent <= '0;
    end else begin
      st_open <= trap ? '0 : st_open + ST_CNT_W'(st_alloc) - ST_CNT_W'(st_commit);
      st_sent <= st_sent + ST_CNT_W'(st_commit) - ST_CNT_W'(rf_st_accept);
    end
  end

  wire [ST_CNT_W:0] st_stored = st_open + st_sent;

  always @(*) begin
    assume (rst_n == started);
    assume (!div_ec_valid || ec_due[EC_DELAY-1]);
    assume (!ldq_wb_valid || ld_due[ldq_wb_index]);
    assume (!rf_st_accept || st_sent != '0);
    assume (!rf_st_error || st_sent != '0);
    assume (!(st_stored == (ST_CNT_W + 1)'(RDQ_SQ_DEPTH)) || rf_sq_full);
  end

  // --------------------------------------------------------------------------
  // Binary multiplier and radix conversion reference
  // --------------------------------------------------------------------------
  // Multiplier operations of the last six cycles, the cycles a conversion
  // still holds the multiplier, and the conversion in flight until its E4
  // cycle. A trap cancels the conversion but not the hold.
  wire                     bmul_issue = u_dut.u_slot.slot_reserve && u_dut.u_slot.slot_bmul;
  wire                     xcv_issue = u_dut.u_slot.slot_reserve && u_dut.u_slot.slot_xcv;

  logic [ RDQ_II_BMUL-2:0] bmul_recent;
  logic [         K_W-1:0] xcv_hold;
  logic                    m_xcv_live;
  logic [         K_W-1:0] m_xcv_left;
  logic [RDQ_CB_IDX_W-1:0] m_xcv_index;
  logic [RDQ_CB_DEPTH-1:0] xcv_entry;

  always @(posedge clk) begin
    if (!rst_n) begin
      bmul_recent <= '0;
      xcv_hold    <= '0;
    end else begin
      bmul_recent <= {bmul_recent[RDQ_II_BMUL-3:0], bmul_issue};
      xcv_hold    <= xcv_issue ? engine_k - 1'b1 : (xcv_hold != '0) ? xcv_hold - 1'b1 : '0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_xcv_live <= 1'b0;
    end else if (xcv_issue) begin
      m_xcv_live  <= 1'b1;
      m_xcv_left  <= engine_k - 1'b1;
      m_xcv_index <= cb_tail;
    end else if (trap || (m_xcv_live && m_xcv_left == '0)) begin
      m_xcv_live <= 1'b0;
    end else if (m_xcv_live) begin
      m_xcv_left <= m_xcv_left - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      xcv_entry[cb_tail] <= xcv_issue;
    end
  end

  // --------------------------------------------------------------------------
  // Divide reference
  // --------------------------------------------------------------------------
  // The divide leaves E8 k + 4 cycles after IS unless a trap cancels it
  // before it commits early. Its destination and placeholder are taken at
  // the early commit, and a later port 0 write of the destination marks it
  // overwritten.
  logic                    m_div_live;
  logic                    m_div_early;
  logic [      LEFT_W-1:0] m_div_left;
  logic [RDQ_CB_IDX_W-1:0] m_div_index;
  logic [   RDQ_REG_W-1:0] m_div_dst;
  logic [RDQ_RQ_IDX_W-1:0] m_div_report;
  logic                    m_div_over;
  logic                    m_div_ok;
  logic                    m_div_dsqrt;

  wire  [   RDQ_REG_W-1:0] head_dst = cb_dst[cb_head*RDQ_REG_W+:RDQ_REG_W];
  wire                     m_div_due = m_div_live && m_div_left == '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_div_live  <= 1'b0;
      m_div_early <= 1'b0;
      m_div_ok    <= 1'b0;
    end else if (div_issue) begin
      m_div_live  <= 1'b1;
      m_div_early <= 1'b0;
      m_div_ok    <= 1'b0;
      m_div_left  <= LEFT_W'(engine_k) + LEFT_W'(E4_TO_E8 - 1);
      m_div_index <= cb_tail;
      m_div_dsqrt <= u_dut.u_slot.slot_opcode == RDQ_OP_SQRT &&
          u_dut.u_slot.slot_format != RDQ_FMT_B128;
    end else if (m_div_due || (trap && !m_div_early)) begin
      m_div_live  <= 1'b0;
      m_div_early <= 1'b0;
      m_div_ok    <= 1'b0;
    end else begin
      if (m_div_live) begin
        m_div_left <= m_div_left - 1'b1;
      end
      if (div_ec_valid && m_div_live) begin
        m_div_ok <= div_ec_ok;
      end
      if (early_commit) begin
        m_div_early  <= 1'b1;
        m_div_dst    <= head_dst;
        m_div_report <= rq_push_index;
      end
    end
  end

  always @(posedge clk) begin
    if (early_commit) begin
      m_div_over <= 1'b0;
    end else if (rf_wen0 && rf_waddr0 == m_div_dst) begin
      m_div_over <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Decimal multiplier and divide engine reference
  // --------------------------------------------------------------------------
  // Cycles left until the decimal multiplier's E4 cycle, and until the
  // divide engine's result is forwarded from E8. A trap stops neither. A
  // bit per completion buffer entry marks the entries of decimal FMAs.
  wire                     engine_issue = u_dut.u_slot.slot_reserve;
  wire                     dmul_issue = engine_issue && u_dut.u_slot.slot_dmul;
  wire                     dfma_issue = dmul_issue && u_dut.u_slot.slot_opcode == RDQ_OP_FMA;
  wire                     pipe_issue = u_dut.iss_fire_is && !u_dut.dec_trap_ill &&
      !u_dut.dec_engine && !u_dut.dec_load;

  logic [         K_W-1:0] dmul_hold;
  logic [      LEFT_W-1:0] div_hold;
  logic [RDQ_CB_DEPTH-1:0] dfma_entry;
  logic                    dmul_fma;

  always @(posedge clk) begin
    if (!rst_n) begin
      dmul_hold <= '0;
      div_hold  <= '0;
    end else begin
      dmul_hold <= dmul_issue ? engine_k - 1'b1 : (dmul_hold != '0) ? dmul_hold - 1'b1 : '0;
      div_hold  <= div_issue ? LEFT_W'(engine_k) + LEFT_W'(E4_TO_E8 - 1) :
          (div_hold != '0) ? div_hold - 1'b1 : '0;
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      dfma_entry[cb_tail] <= dfma_issue;
    end
    if (dmul_issue) begin
      dmul_fma <= dfma_issue;
    end
  end

  // Engine and offset of each class by opcode and format
  function automatic [K_W-1:0] class_k(input [RDQ_OPC_W-1:0] opcode,
                                       input [RDQ_FMT_W-1:0] format);
    case (opcode)
      RDQ_OP_MUL:
      class_k = (format == RDQ_FMT_D64) ? K_W'(RDQ_K_DMUL16) :
          (format == RDQ_FMT_D128) ? K_W'(RDQ_K_DMUL34) : K_W'(RDQ_K_BMUL);
      RDQ_OP_FMA:
      class_k = (format == RDQ_FMT_D64) ? K_W'(RDQ_K_DFMA16) :
          (format == RDQ_FMT_D128) ? K_W'(RDQ_K_DFMA34) : K_W'(RDQ_K_FMA);
      RDQ_OP_DIV:
      class_k = (format == RDQ_FMT_D64) ? K_W'(RDQ_K_DDIV16) :
          (format == RDQ_FMT_D128) ? K_W'(RDQ_K_DDIV34) : K_W'(RDQ_K_BDIV);
      RDQ_OP_SQRT:
      class_k = (format == RDQ_FMT_D64) ? K_W'(RDQ_K_DSQRT16) :
          (format == RDQ_FMT_D128) ? K_W'(RDQ_K_DSQRT34) : K_W'(RDQ_K_BDIV);
      RDQ_OP_CVTSF, RDQ_OP_CVTUF, RDQ_OP_CVTFS, RDQ_OP_CVTFU: class_k = K_W'(RDQ_K_DCVT);
      RDQ_OP_CVTD32, RDQ_OP_CVTD64, RDQ_OP_CVTD128: class_k = K_W'(RDQ_K_CVBD);
      RDQ_OP_CVTB64, RDQ_OP_CVTB128: class_k = K_W'(RDQ_K_CVDB);
      default: class_k = '0;
    endcase
  endfunction

  wire [RDQ_OPC_W-1:0] is_opcode = u_dut.iq_opcode;
  wire [RDQ_FMT_W-1:0] is_format = u_dut.iq_format;
  wire is_dec = is_format == RDQ_FMT_D64 || is_format == RDQ_FMT_D128;
  wire class_dmul = (is_opcode == RDQ_OP_MUL || is_opcode == RDQ_OP_FMA) && is_dec;
  wire class_div = is_opcode == RDQ_OP_DIV || is_opcode == RDQ_OP_SQRT;

  // --------------------------------------------------------------------------
  // Control line and slot records
  // --------------------------------------------------------------------------
  localparam integer STAGES = RDQ_LAT_PIPE;
  localparam integer RECORDS = 4;
  localparam integer DMUL_RECORD = 2;
  localparam integer DIV_RECORD = 3;
  localparam integer E3 = 2;
  localparam integer E4 = 3;

  wire [STAGES-1:0] ctl_valid = u_dut.u_ctl.ctl_valid_q;
  wire [STAGES-1:0] ctl_engine = u_dut.u_ctl.ctl_engine_q;
  wire [STAGES-1:0] ctl_div = u_dut.u_ctl.ctl_div_q;
  wire [STAGES*RDQ_CB_IDX_W-1:0] ctl_index = u_dut.u_ctl.ctl_index_q;

  wire [RECORDS-1:0] record_valid = {
    u_dut.u_slot.gen_record[3].valid_q,
    u_dut.u_slot.gen_record[2].valid_q,
    u_dut.u_slot.gen_record[1].valid_q,
    u_dut.u_slot.gen_record[0].valid_q
  };
  wire [RECORDS-1:0] record_live = {
    u_dut.u_slot.gen_record[3].live_q,
    u_dut.u_slot.gen_record[2].live_q,
    u_dut.u_slot.gen_record[1].live_q,
    u_dut.u_slot.gen_record[0].live_q
  };
  wire [RECORDS*K_W-1:0] record_count = {
    u_dut.u_slot.gen_record[3].count_q,
    u_dut.u_slot.gen_record[2].count_q,
    u_dut.u_slot.gen_record[1].count_q,
    u_dut.u_slot.gen_record[0].count_q
  };
  wire [RECORDS*RDQ_CB_IDX_W-1:0] record_index = {
    u_dut.u_slot.gen_record[3].index_q,
    u_dut.u_slot.gen_record[2].index_q,
    u_dut.u_slot.gen_record[1].index_q,
    u_dut.u_slot.gen_record[0].index_q
  };
  wire [K_W-1:0] bmul_gap = u_dut.u_slot.slot_bmul_gap_q;
  wire [LEFT_W-1:0] div_left = u_dut.u_slot.slot_div_left_q;

  function automatic [K_W-1:0] count_of(input integer record);
    count_of = record_count[record*K_W+:K_W];
  endfunction

  function automatic [RDQ_CB_IDX_W-1:0] stage_index(input integer stage);
    stage_index = ctl_index[stage*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];
  endfunction

  // Pipeline operations in E1 to E3. Engine operations leave after E2.
  wire [E3:0] pipe_stage = {ctl_valid[E3], ctl_valid[1:0] & ~ctl_engine[1:0]};

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================
  // The assertions from here to the properties describe the reachable state
  // for the induction. They are proved with the rest.

  // --------------------------------------------------------------------------
  // Completion buffer shape
  // --------------------------------------------------------------------------
  always @(*) begin
    if (rst_n) begin
      assert (cb_count <= CB_CNT_W'(RDQ_CB_DEPTH));
      assert (cb_tail == RDQ_CB_IDX_W'(cb_head + cb_count));
      assert (cb_head_onehot == RDQ_CB_DEPTH'(1) << cb_head);
    end
  end

  for (genvar entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_shape
    wire [RDQ_CB_IDX_W-1:0] place = RDQ_CB_IDX_W'(entry) - cb_head;

    always @(*) begin
      if (rst_n) begin
        assert (cb_valid[entry] == (CB_CNT_W'(place) < cb_count));
        assert (!cb_done[entry] || cb_valid[entry]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Slot records
  // --------------------------------------------------------------------------
  for (genvar first = 0; first < RECORDS; first++) begin : gen_record
    wire [K_W-1:0] count = count_of(first);

    always @(*) begin
      if (rst_n) begin
        assert (!record_live[first] || record_valid[first]);
        assert (!record_valid[first] || count < K_W'(RDQ_K_MAX));
        assert (!(record_valid[first] && pipe_stage[0] && count == K_W'(3)));
        assert (!(record_valid[first] && pipe_stage[1] && count == K_W'(2)));
        assert (!(record_valid[first] && pipe_stage[2] && count == K_W'(1)));
      end
    end

    for (genvar second = first + 1; second < RECORDS; second++) begin : gen_pair
      always @(*) begin
        if (rst_n) begin
          assert (!(record_valid[first] && record_valid[second]) || count != count_of(second));
        end
      end
    end
  end

  // A radix conversion's record is level with the spacing counter, which
  // then runs from k - 1 instead of 6.
  wire [K_W-1:0] gap_near = bmul_gap + K_W'(RDQ_K_BMUL - RDQ_II_BMUL);
  wire [K_W-1:0] gap_far = bmul_gap + K_W'(RDQ_K_FMA - RDQ_II_BMUL);
  wire [1:0] level_seen = {
    record_valid[1] && count_of(1) == bmul_gap, record_valid[0] && count_of(0) == bmul_gap
  };
  wire [1:0] ahead_seen = {
    record_valid[1] && (count_of(1) == gap_near || count_of(1) == gap_far),
    record_valid[0] && (count_of(0) == gap_near || count_of(0) == gap_far)
  };
  wire youngest_seen = level_seen != '0 || ahead_seen != '0;
  wire [K_W-1:0] bmul_older = (count_of(0) < count_of(1)) ? count_of(0) : count_of(1);

  always @(*) begin
    if (rst_n) begin
      assert (bmul_gap == '0 || youngest_seen);
      assert (bmul_gap != '0 || ((!record_valid[0] || count_of(
          0
      ) <= K_W'(5)) && (!record_valid[1] || count_of(
          1
      ) <= K_W'(5))));
      assert (!(record_valid[0] && record_valid[1]) || bmul_older + K_W'(2) <= bmul_gap);
      assert (bmul_gap <= K_W'(RDQ_K_CVBD - 1));
      assert (xcv_hold == '0 || xcv_hold == bmul_gap);
      assert (bmul_gap < K_W'(RDQ_II_BMUL) || (xcv_hold == bmul_gap && level_seen != '0));
      assert ((bmul_recent & (bmul_recent - 1'b1)) == '0);
      for (int age = 0; age < RDQ_II_BMUL - 1; age++) begin
        assert (!bmul_recent[age] || bmul_gap == K_W'(RDQ_II_BMUL - 1 - age) ||
            bmul_gap == K_W'(RDQ_K_CVDB - 1 - age) || bmul_gap == K_W'(RDQ_K_CVBD - 1 - age));
      end
      assert (!record_valid[DIV_RECORD] || div_left == LEFT_W'(count_of(
          DIV_RECORD
      )) + LEFT_W'(E4_TO_E8));
      assert (div_hold == div_left);
      assert (div_hold <= LEFT_W'(E4_TO_E8) || record_valid[DIV_RECORD]);
      assert (dmul_hold == ((record_valid[DMUL_RECORD] && count_of(DMUL_RECORD) != '0) ?
          count_of(DMUL_RECORD) : '0));
    end
  end

  // --------------------------------------------------------------------------
  // Radix conversion in the multiplier
  // --------------------------------------------------------------------------
  // Until its E4 cycle the conversion is in a binary multiplier record, live
  // unless a trap has cancelled it.
  always @(*) begin
    if (rst_n) begin
      assert (!m_xcv_live || xcv_hold == m_xcv_left);
      assert (!(m_xcv_live && m_xcv_left != '0) || (record_valid[0] && record_live[0] && count_of(
          0
      ) == m_xcv_left && record_index[0+:RDQ_CB_IDX_W] == m_xcv_index) ||
          (record_valid[1] && record_live[1] && count_of(
          1
      ) == m_xcv_left && record_index[RDQ_CB_IDX_W+:RDQ_CB_IDX_W] == m_xcv_index));
      assert (!m_xcv_live || (cb_valid[m_xcv_index] && !cb_done[m_xcv_index] &&
          xcv_entry[m_xcv_index]));
    end
  end

  // The divide record is left out, because an early-committed divide frees
  // its entry while the record still counts.
  for (genvar record = 0; record < DIV_RECORD; record++) begin : gen_xcv_record
    wire [RDQ_CB_IDX_W-1:0] index = record_index[record*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];

    always @(*) begin
      if (rst_n) begin
        assert (!(record_valid[record] && record_live[record] && count_of(record) != '0 &&
                  xcv_entry[index]) || (record != DMUL_RECORD && m_xcv_live &&
                                        m_xcv_index == index && m_xcv_left == count_of(record)));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Divide in flight
  // --------------------------------------------------------------------------
  // Before E4 the divide is in its slot record, from E4 on it is in the
  // control line. Its decision is due while it is in E1, E2 and one cycle
  // after.
  always @(*) begin
    if (rst_n) begin
      assert (div_live == m_div_live);
      assert (div_early == m_div_early);
      assert (!m_div_early || m_div_live);
      assert (!m_div_ok || (m_div_live && ec_due == '0));
      assert (!m_div_live || div_index == m_div_index);
      assert (!m_div_early || (div_dst == m_div_dst && div_report == m_div_report &&
          div_write_q == !m_div_over));
      assert (!m_div_live || div_left == m_div_left);
      assert (!(m_div_live && m_div_left >= LEFT_W'(E4_TO_E8)) ||
          (record_valid[DIV_RECORD] && record_live[DIV_RECORD] &&
          LEFT_W'(count_of(
          DIV_RECORD
      )) + LEFT_W'(E4_TO_E8) == m_div_left &&
          record_index[DIV_RECORD*RDQ_CB_IDX_W+:RDQ_CB_IDX_W] == m_div_index));
      assert (!record_live[DIV_RECORD] || (m_div_live && LEFT_W'(count_of(
          DIV_RECORD
      )) + LEFT_W'(E4_TO_E8) == m_div_left));
      assert ((ctl_valid[0] && ctl_div[0]) == ec_due[0]);
      assert ((ctl_valid[1] && ctl_div[1]) == ec_due[1]);
      assert (!ec_due[0] || (m_div_live && !m_div_early && stage_index(0) == m_div_index));
      assert (!ec_due[1] || (m_div_live && !m_div_early && stage_index(1) == m_div_index));
      assert (!ec_due[2] || (m_div_live && !m_div_early));
      assert ((ec_due & (ec_due - 1'b1)) == '0);
      assert (!(ctl_valid[E3] && (ctl_engine[E3] || ctl_div[E3])));
      assert (!(ctl_valid[0] && ctl_div[0]) || ctl_engine[0]);
      assert (!(ctl_valid[1] && ctl_div[1]) || ctl_engine[1]);
      assert (!ec_due[0] || m_div_left >= LEFT_W'(DIV_K_MIN + E4_TO_E8 - 1));
      assert (!ec_due[1] || m_div_left >= LEFT_W'(DIV_K_MIN + E4_TO_E8 - 2));
      assert (!ec_due[2] || m_div_left >= LEFT_W'(DIV_K_MIN + E4_TO_E8 - 3));
    end
  end

  for (genvar stage = E4; stage < STAGES; stage++) begin : gen_div_stage
    localparam [LEFT_W-1:0] LEFT = LEFT_W'(STAGES - 1 - stage);

    always @(*) begin
      if (rst_n) begin
        assert ((ctl_valid[stage] && ctl_div[stage]) == (m_div_live && m_div_left == LEFT));
        assert (!(ctl_valid[stage] && ctl_div[stage]) || m_div_early || stage_index(
            stage
        ) == m_div_index);
        assert (!(ctl_valid[stage] && ctl_div[stage]) || ctl_engine[stage]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Operations in flight
  // --------------------------------------------------------------------------
  // Each valid entry that is not done has exactly one operation in flight
  // that will complete it: a pipeline operation or an engine result in the
  // control line, a counting slot record, a load whose response is due, or
  // the divide before its early commit. Engine operations in E1 and E2 and
  // the divide's own record and stages are not counted again.
  for (genvar entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_flight
    logic [STAGES-1:0] in_stage;
    logic [       2:0] in_record;

    for (genvar stage = 0; stage < STAGES; stage++) begin : gen_stage
      if (stage < E3) begin : gen_early
        assign in_stage[stage] = ctl_valid[stage] && !ctl_engine[stage] && stage_index(
            stage
        ) == entry;
      end else begin : gen_late
        assign in_stage[stage] = ctl_valid[stage] && !ctl_div[stage] && stage_index(stage) == entry;
      end
    end

    for (genvar record = 0; record < 3; record++) begin : gen_rec
      assign in_record[record] = record_valid[record] && record_live[record] && count_of(
          record
      ) != '0 && record_index[record*RDQ_CB_IDX_W+:RDQ_CB_IDX_W] == entry;
    end

    wire in_div = m_div_live && !m_div_early && m_div_index == entry;
    wire [STAGES+4:0] sources = {in_stage, in_record, ld_due[entry], in_div};

    always @(*) begin
      if (rst_n) begin
        assert ((sources & (sources - 1'b1)) == '0);
        assert ((sources != '0) == (cb_valid[entry] && !cb_done[entry]));
        assert (!in_div || (cb_div[entry] && cb_early[entry] == m_div_ok));
        assert (!(cb_valid[entry] && cb_div[entry] && !cb_done[entry]) || in_div);
        assert (!(cb_valid[entry] && cb_early[entry]) || cb_div[entry]);
        assert (!(cb_valid[entry] && cb_div[entry]) || (cb_write_reg[entry] &&
            !u_dut.u_cb.cb_ill_all[entry] && !cb_store[entry] && !u_dut.u_cb.cb_rdcr_all[entry]));
      end
    end
  end

`ifdef FV_ENG_RQ
  // --------------------------------------------------------------------------
  // Report queue
  // --------------------------------------------------------------------------
  // Stores wait for the L1 in a model of their own, so that the queue's
  // store FIFO is compared with it.
  logic [RDQ_RQ_IDX_W-1:0] st_report                                                [RDQ_SQ_DEPTH];
  logic [RDQ_SQ_IDX_W-1:0] st_first;
  logic [    ST_CNT_W-1:0] st_held;

  wire                     store_push = rq_push && rq_push_pending && rq_push_store;

  always @(posedge clk) begin
    if (!rst_n) begin
      st_first <= '0;
      st_held  <= '0;
    end else begin
      if (store_push) begin
        st_report[RDQ_SQ_IDX_W'(st_first+st_held)] <= rq_push_index;
      end
      if (rq_store_fill) begin
        st_first <= st_first + 1'b1;
      end
      st_held <= st_held + ST_CNT_W'(store_push) - ST_CNT_W'(rq_store_fill && st_held != '0);
    end
  end

  function automatic logic in_window(input logic [RDQ_RQ_IDX_W-1:0] index);
    in_window = RQ_CNT_W'(RDQ_RQ_IDX_W'(index - rq_head)) < rq_count;
  endfunction

  function automatic [RDQ_RQ_IDX_W-1:0] st_model(input integer place);
    st_model = st_report[RDQ_SQ_IDX_W'(st_first+place)];
  endfunction

  function automatic [RDQ_RQ_IDX_W-1:0] st_queue(input integer place);
    st_queue = u_dut.u_rq.rq_st_all[RDQ_SQ_IDX_W'(u_dut.u_rq.rq_st_head_q + place)*
        RDQ_RQ_IDX_W+:RDQ_RQ_IDX_W];
  endfunction

  always @(*) begin
    if (rst_n) begin
      assert (rq_count <= RQ_CNT_W'(RDQ_RQ_DEPTH));
      assert (u_dut.u_rq.rq_tail_q == RDQ_RQ_IDX_W'(rq_head + rq_count));
      assert (st_held <= ST_CNT_W'(RDQ_SQ_DEPTH));
      assert (st_held == st_sent);
      assert (rq_st_count == st_held);
      assert (u_dut.u_rq.rq_st_head_q == st_first);
      assert (u_dut.u_rq.rq_st_tail_q == RDQ_SQ_IDX_W'(st_first + st_held));
      assert (st_open <= ST_CNT_W'(RDQ_SQ_DEPTH) && st_sent <= ST_CNT_W'(RDQ_SQ_DEPTH));
      assert (st_stored <= (ST_CNT_W + 1)'(RDQ_SQ_DEPTH));
      assert ($countones(cb_valid & cb_store) == st_open);
      assert (!m_div_early || in_window(m_div_report));
    end
  end

  for (genvar place = 0; place < RDQ_SQ_DEPTH; place++) begin : gen_store
    wire held = ST_CNT_W'(place) < st_held;

    always @(*) begin
      if (rst_n) begin
        assert (!held || st_queue(place) == st_model(place));
        assert (!held || in_window(st_model(place)));
        assert (!held || rq_pending[st_model(place)]);
        assert (!(held && m_div_early) || st_model(place) != m_div_report);
        if (place + 1 < RDQ_SQ_DEPTH) begin
          assert (!(ST_CNT_W'(place + 1) < st_held) || RDQ_RQ_IDX_W'(st_model(place) - rq_head) <
                  RDQ_RQ_IDX_W'(st_model(place + 1) - rq_head));
        end
      end
    end
  end

  // Waiting placeholders lie inside the queue.
  for (genvar entry = 0; entry < RDQ_RQ_DEPTH; entry++) begin : gen_placeholder
    always @(*) begin
      if (rst_n) begin
        assert (!rq_pending[entry] || in_window(RDQ_RQ_IDX_W'(entry)));
      end
    end
  end

`endif

`ifdef FV_ENG_SB
  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  for (genvar entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_sb_entry
    wire [   RDQ_REG_W-1:0] dst = cb_dst[entry*RDQ_REG_W+:RDQ_REG_W];
    wire [RDQ_CB_IDX_W-1:0] producer = sb_producers[dst*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];
    wire [RDQ_CB_IDX_W-1:0] place = RDQ_CB_IDX_W'(entry) - cb_head;
    wire [RDQ_CB_IDX_W-1:0] producer_place = producer - cb_head;
    wire                    writer = cb_valid[entry] && cb_write_reg[entry];

    always @(*) begin
      if (rst_n) begin
        assert (!writer || (sb_pending[dst] && !sb_div[dst]));
        assert (!writer || producer == entry || place < producer_place);
      end
    end
  end

`endif

  // ==========================================================================
  // Properties
  // ==========================================================================
  // --------------------------------------------------------------------------
  // Completion buffer and scoreboard with early commit
  // --------------------------------------------------------------------------
  logic [       SEQ_W-1:0] alloc_seq;
  logic [       SEQ_W-1:0] commit_seq;
  logic [       SEQ_W-1:0] entry_seq  [RDQ_CB_DEPTH];
  logic [RDQ_CB_DEPTH-1:0] discarded;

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
        discarded  <= cb_valid & ~cb_head_onehot;
      end else if (commit) begin
        commit_seq <= commit_seq + 1'b1;
      end
    end
  end

  // An undone entry commits only as the early commit of the divide in
  // flight, after a decision that allowed it.
  wire early_allowed = m_div_live && m_div_ok && !m_div_early && m_div_index == cb_head &&
      cb_div[cb_head] && !div_finish;

  // --------------------------------------------------------------------------
  // Error reference
  // --------------------------------------------------------------------------
  // The error masks are read from the entry flops and the deferred divide
  // check from the E8 mask of the unit. An undone entry with a PAR mask traps
  // without waiting for its result.
  wire par_trap = commit && u_dut.u_cb.cb_par_trap_all[cb_head];

  // The words each source reads, from the word table of the interface
  // specification. Only the decoder's illegal flag is taken from the unit.
  function automatic [RDQ_PAR_W-1:0] format_words(input [RDQ_FMT_W-1:0] format);
    case (format)
      RDQ_FMT_D32: format_words = 4'b0001;
      RDQ_FMT_D64, RDQ_FMT_B64: format_words = 4'b0011;
      default: format_words = 4'b1111;
    endcase
  endfunction

  function automatic [3*RDQ_PAR_W-1:0] read_words(input [RDQ_OPC_W-1:0] opcode,
                                                  input [RDQ_FMT_W-1:0] format);
    case (opcode)
      RDQ_OP_ADD, RDQ_OP_SUB, RDQ_OP_CMPQ, RDQ_OP_CMPS, RDQ_OP_MIN, RDQ_OP_MAX, RDQ_OP_QUANT,
          RDQ_OP_SAMEQ, RDQ_OP_CPSGN, RDQ_OP_MUL, RDQ_OP_DIV:
      read_words = {4'b0000, format_words(format), format_words(format)};
      RDQ_OP_FMA: read_words = {3{format_words(format)}};
      RDQ_OP_RINT, RDQ_OP_RINTX, RDQ_OP_SCALEB, RDQ_OP_LOGB, RDQ_OP_CLASS, RDQ_OP_NEG, RDQ_OP_ABS,
          RDQ_OP_SQRT, RDQ_OP_CVTW, RDQ_OP_CVTN, RDQ_OP_CVTFS, RDQ_OP_CVTFU, RDQ_OP_CVTD32,
          RDQ_OP_CVTD64, RDQ_OP_CVTD128, RDQ_OP_CVTB64, RDQ_OP_CVTB128, RDQ_OP_ST:
      read_words = {8'h00, format_words(format)};
      RDQ_OP_MVHL, RDQ_OP_MVRH: read_words = {8'h00, 4'b1100};
      RDQ_OP_MVHH, RDQ_OP_MVRL: read_words = {8'h00, 4'b0011};
      default: read_words = '0;
    endcase
  endfunction

  wire [3*RDQ_PAR_W-1:0] words_is = u_dut.dec_trap_ill ? '0 : read_words(is_opcode, is_format);

  // Entries whose E1 parity result has been written, in E2
  logic [RDQ_CB_DEPTH-1:0] e1_joined;

  always @(posedge clk) begin
    for (int entry = 0; entry < RDQ_CB_DEPTH; entry++) begin
      if (alloc && cb_tail == entry) begin
        e1_joined[entry] <= words_is == '0;
      end else if (ctl_valid[1] && stage_index(1) == entry) begin
        e1_joined[entry] <= 1'b1;
      end
    end
  end

  // Deferred errors
  wire div_error = div_finish && m_div_early && u_dut.iss_chk_e8 != '0;
  wire store_error = rf_st_error;
  wire defer = div_error || store_error;
  logic defer_q;

  always @(posedge clk) begin
    defer_q <= rst_n && defer;
  end

  for (genvar entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_e1_joined
    always @(*) begin
      if (rst_n) begin
        assert (!(cb_valid[entry] && cb_div[entry]) ||
            e1_joined[entry] == u_dut.u_cb.cb_e1_all[entry]);
        assert (!(cb_valid[entry] && !cb_done[entry]) ||
            u_dut.u_cb.cb_chk_all[entry*RDQ_CHK_W+:RDQ_CHK_W] == '0);
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (!alloc || !cb_valid[cb_tail]);
      assert (!(alloc && trap));
      assert (!commit || (cb_valid[cb_head] && (cb_done[cb_head] || early_allowed || par_trap)));
      assert (early_commit == (commit && !cb_done[cb_head] && !par_trap));

      // Precise errors
      assert (!(u_dut.cb_head_error && (rf_wen0 || st_commit || u_dut.iss_retire_cm ||
          u_dut.u_cr.cr_write)));
      assert (!(commit && u_dut.cb_head_error) || trap);
      assert (!early_commit || (e1_joined[cb_head] && !u_dut.u_cb.cb_par_trap_all[cb_head]));

      // Deferred errors
      assert (!defer || (!commit && !rq_push && !rf_wen0 && !st_commit && trap &&
          !u_dut.iss_retire_cm && !u_dut.u_cr.cr_write));
      assert (!(defer && div_live && !div_early) || u_dut.iss_div_cancel);
      assert (!div_error || !u_dut.u_cr.cr_sticky);
      assert (!defer_q || (cb_count == '0 && u_dut.u_iq.iq_count_q == '0 &&
          u_dut.iss_trap_pending_q && (ctl_valid & ~(ctl_div & {STAGES{div_early}})) == '0 &&
          record_live[2:0] == '0 && (!record_live[3] || div_early)));
      assert (!commit || entry_seq[cb_head] == commit_seq);
      assert (!commit || !discarded[cb_head]);
      assert (SEQ_W'(alloc_seq - commit_seq) == SEQ_W'(cb_count));
      assert ((discarded & cb_valid) == '0);
    end
  end

  for (genvar entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_cb
    wire [RDQ_CB_IDX_W-1:0] place = RDQ_CB_IDX_W'(entry) - cb_head;

    always @(*) begin
      if (rst_n) begin
        assert (!cb_valid[entry] || entry_seq[entry] == SEQ_W'(commit_seq + place));
      end
    end
  end

`ifdef FV_ENG_SB
  // A pending register names a valid writer, or waits for the early-committed
  // divide, whose destination it is and which has not been overwritten.
  for (genvar index = 0; index < RDQ_NREG; index++) begin : gen_sb_reg
    wire [RDQ_CB_IDX_W-1:0] producer = sb_producers[index*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];

    always @(*) begin
      if (rst_n) begin
        assert (!sb_pending[index] || sb_div[index] || (cb_valid[producer] &&
            cb_write_reg[producer] && cb_dst[producer*RDQ_REG_W+:RDQ_REG_W] == index));
        assert (!sb_div[index] || (sb_pending[index] && m_div_early && !m_div_over &&
            m_div_dst == index));
      end
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (!(m_div_early && !m_div_over) || sb_pending[m_div_dst]);
    end
  end

`endif

  // --------------------------------------------------------------------------
  // Register write port 1
  // --------------------------------------------------------------------------
  // Port 1 writes only the destination of an early-committed divide as it
  // leaves E8, and only while no younger commit has written that register
  // through port 0 since the early commit. A port 0 write of the same
  // register in the same cycle wins in the register file.
  always @(*) begin
    if (rst_n) begin
      assert (rf_wen1 == (div_finish && m_div_early && !m_div_over));
      assert (!rf_wen1 || rf_waddr1 == m_div_dst);
    end
  end

  // --------------------------------------------------------------------------
  // Divide through a trap
  // --------------------------------------------------------------------------
  // A divide leaves E8 exactly k + 4 cycles after IS unless a trap cancelled
  // it before its early commit. An early-committed divide completes its own
  // placeholder as it leaves, also after a trap.
  always @(*) begin
    if (rst_n) begin
      assert (div_finish == m_div_due);
    end
  end

`ifdef FV_ENG_RQ
  always @(*) begin
    if (rst_n) begin
      assert (!(div_finish && m_div_early) || (rq_fill && rq_fill_index == m_div_report &&
          rq_pending[m_div_report]));
      assert (!rq_fill || (div_finish && m_div_early));
      assert (!m_div_early || rq_pending[m_div_report]);
    end
  end

  // --------------------------------------------------------------------------
  // Report placeholders
  // --------------------------------------------------------------------------
  always @(*) begin
    if (rst_n) begin
      // Placeholders are pushed by an early commit or a store commit only
      assert (!rq_push || rq_push_pending == (early_commit || st_commit));
      assert (store_push == st_commit);

      // Every completion names a waiting placeholder, the divide its own and
      // a store the oldest one
      assert (!rq_fill || (m_div_early && rq_fill_index == m_div_report &&
          rq_pending[rq_fill_index]));
      assert (!rq_store_fill || (st_held != '0 && rq_st_fill_index == st_model(
          0
      ) && rq_pending[rq_st_fill_index]));

      // Only complete reports leave the queue
      assert (!u_dut.u_rq.rq_pop || !rq_pending[rq_head]);
    end
  end

`endif

  // --------------------------------------------------------------------------
  // E4 slot
  // --------------------------------------------------------------------------
  always @(*) begin
    if (rst_n) begin
      assert ((inject_hit & (inject_hit - 1'b1)) == '0);
      assert (!(slot_inject && iss_valid_e3));
    end
  end

  // --------------------------------------------------------------------------
  // Radix conversions
  // --------------------------------------------------------------------------
  // Multiplier operations are 7 cycles apart, and none issues from a
  // conversion's IS cycle until its E4 cycle. The conversion enters E4 in
  // that cycle unless a trap cancelled it, and a conversion result enters
  // E4 at no other time. Its entry is never committed before it is done.
  wire xcv_in_e4 = ctl_valid[E4] && ctl_engine[E4] && !ctl_div[E4] && xcv_entry[stage_index(E4)];

  always @(*) begin
    if (rst_n) begin
      assert (!bmul_issue || bmul_recent == '0);
      assert (!bmul_issue || xcv_hold == '0);
      assert (!(m_xcv_live && m_xcv_left == '0) || (ctl_valid[E4] && ctl_engine[E4] &&
          !ctl_div[E4] && stage_index(
          E4
      ) == m_xcv_index));
      assert (!xcv_in_e4 || (m_xcv_live && m_xcv_left == '0 && stage_index(E4) == m_xcv_index));
      assert (!(commit && xcv_entry[cb_head] && !cb_done[cb_head] && !par_trap));
    end
  end

  for (genvar entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_xcv
    always @(*) begin
      if (rst_n) begin
        assert (!(cb_valid[entry] && xcv_entry[entry]) || !cb_div[entry]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Engine classes
  // --------------------------------------------------------------------------
  // Every engine class takes its engine and its offset k by opcode and
  // format. The decimal multiplier holds one MUL or FMA from IS to its E4
  // cycle and the divide engine one divide or square root until its result
  // is forwarded, also after a trap, and a cancelled operation keeps its E4
  // cycle. A decimal FMA's entry is never committed before it is done and is
  // never marked as a divide.
  always @(*) begin
    if (rst_n) begin
      assert (!engine_issue || engine_k == class_k(is_opcode, is_format));
      assert (!engine_issue || (u_dut.u_slot.slot_dmul == class_dmul &&
          u_dut.u_slot.slot_div == class_div));
      assert (!dmul_issue || dmul_hold == '0);
      assert (u_dut.slot_dmul_busy == (dmul_hold != '0));
      assert (!div_issue || div_hold == '0);
      assert (u_dut.slot_div_busy == (div_hold != '0));
      assert (!(dmul_hold != '0 && ((pipe_issue && dmul_hold == K_W'(4)) ||
          (engine_issue && dmul_hold == engine_k))));
      assert (!(div_hold > LEFT_W'(E4_TO_E8) && ((pipe_issue && div_hold == LEFT_W'(8)) ||
          (engine_issue && div_hold == LEFT_W'(engine_k) + LEFT_W'(E4_TO_E8)))));
      assert (!(commit && dfma_entry[cb_head] && !cb_done[cb_head] && !par_trap));
    end
  end

  for (genvar entry = 0; entry < RDQ_CB_DEPTH; entry++) begin : gen_dfma
    always @(*) begin
      if (rst_n) begin
        assert (!(cb_valid[entry] && dfma_entry[entry]) || !cb_div[entry]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reachability
  // --------------------------------------------------------------------------
`ifdef FV_COVER
  // A trap has been taken behind the early-committed divide in flight
  logic spared;

  always @(posedge clk) begin
    if (!rst_n || div_issue) begin
      spared <= 1'b0;
    end else if (trap && m_div_early) begin
      spared <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      cover (early_commit);
      cover (trap && m_div_early);
      cover (slot_inject);
      cover (ldq_wb_valid && cb_valid[ldq_wb_index]);
      cover (rq_store_fill);
      cover (spared && rf_wen1 && rq_fill);
      cover (xcv_issue && ((record_valid[0] && count_of(
          0
      ) != '0) || (record_valid[1] && count_of(
          1
      ) != '0)));
      cover (u_dut.iss_stall_struct_is && u_dut.dec_xcv && u_dut.slot_bmul_busy);
      cover (trap && m_xcv_live);
      cover (u_dut.iss_stall_struct_is && u_dut.dec_dmul && is_opcode == RDQ_OP_FMA &&
          u_dut.slot_dmul_busy);
      cover (trap && dmul_hold != '0 && dmul_fma);
      cover (ctl_valid[E4] && ctl_engine[E4] && dfma_entry[stage_index(E4)]);
      cover (early_commit && m_div_dsqrt);

      // Error traps
      cover (par_trap && !cb_done[cb_head]);
      cover (store_error && u_dut.cb_head_ready && !u_dut.rq_full);
      cover (defer && u_dut.iss_trap_pending_q);
      cover (div_error && rf_wen1);
    end
  end
`endif

endmodule
