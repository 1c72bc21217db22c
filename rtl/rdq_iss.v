// ============================================================================
// rdq_iss.v : issue, completion buffer, retirement and traps
// ============================================================================

module rdq_iss (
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
    retire_valid,
    retire_ready,
    retire_tag,
    retire_flags,
    retire_trap,
    retire_cause,
    retire_host,
    trap_ack,
    rf_raddr0,
    rf_raddr1,
    rf_raddr2,
    rf_rdata0,
    rf_rdata1,
    rf_rdata2,
    rf_rpar0,
    rf_rpar1,
    rf_rpar2,
    rf_wen0,
    rf_waddr0,
    rf_wdata0,
    rf_wpar0,
    rf_wen1,
    rf_waddr1,
    rf_wdata1,
    rf_wpar1,
    iss_valid_e1,
    iss_valid_e2,
    iss_valid_e3,
    iss_valid_e4,
    iss_valid_e5,
    iss_valid_e6,
    iss_valid_e7,
    iss_valid_e8,
    iss_opcode_e1,
    iss_opcode_e2,
    iss_opcode_e3,
    iss_opcode_e4,
    iss_opcode_e5,
    iss_opcode_e6,
    iss_opcode_e7,
    iss_opcode_e8,
    iss_format_e1,
    iss_format_e2,
    iss_format_e3,
    iss_format_e4,
    iss_format_e5,
    iss_format_e6,
    iss_format_e7,
    iss_format_e8,
    iss_rm_e1,
    iss_rm_e2,
    iss_rm_e3,
    iss_rm_e4,
    iss_rm_e5,
    iss_rm_e6,
    iss_rm_e7,
    iss_rm_e8,
    iss_src0_e1,
    iss_src1_e1,
    iss_src2_e1,
    iss_host_e1,
    iss_host_e2,
    pak_data_e8,
    pak_flags_e8,
    eng_chk_e6,
    add_chk_e8,
    iss_flush,
    iss_div_cancel,
    iss_trap_enables,
    div_ec_valid,
    div_ec_ok,
    iss_ld_alloc,
    iss_ld_index,
    iss_ld_addr,
    iss_ld_size,
    iss_st_alloc,
    iss_st_addr,
    iss_st_size,
    iss_st_commit,
    iss_st_data,
    iss_st_par,
    rf_lq_full,
    rf_sq_full,
    rf_st_accept,
    rf_st_error,
    ldq_wb_valid,
    ldq_wb_index,
    ldq_wb_data,
    ldq_wb_error,
    ldq_wb_par,
    iss_obs_is_fire,
    iss_obs_is_tag,
    iss_obs_wb_fire,
    iss_obs_wb_tag,
    iss_obs_dwb_fire,
    iss_obs_dwb_tag,
    iss_obs_lwb_fire,
    iss_obs_lwb_tag,
    iss_obs_stall_struct
);

  `include "rdq_defs.vh"

  localparam integer ISS_K_W = 6;
  localparam integer ISS_ADDR_LOW = 4;

  input wire clk;
  input wire rst_n;

  // Issue port
  input wire issue_valid;
  output wire issue_ready;
  input wire [RDQ_OPC_W-1:0] issue_opcode;
  input wire [RDQ_FMT_W-1:0] issue_format;
  input wire [RDQ_RM_W-1:0] issue_rm;
  input wire [RDQ_REG_W-1:0] issue_src0;
  input wire [RDQ_REG_W-1:0] issue_src1;
  input wire [RDQ_REG_W-1:0] issue_src2;
  input wire [RDQ_REG_W-1:0] issue_dst;
  input wire [RDQ_TAG_W-1:0] issue_tag;
  input wire [RDQ_HOST_W-1:0] issue_host;

  // Retire port
  output wire retire_valid;
  input wire retire_ready;
  output wire [RDQ_TAG_W-1:0] retire_tag;
  output wire [RDQ_FLAG_W-1:0] retire_flags;
  output wire retire_trap;
  output wire [RDQ_CAUSE_W-1:0] retire_cause;
  output wire [RDQ_HOST_W-1:0] retire_host;
  input wire trap_ack;

  // Register file
  output wire [RDQ_REG_W-1:0] rf_raddr0;
  output wire [RDQ_REG_W-1:0] rf_raddr1;
  output wire [RDQ_REG_W-1:0] rf_raddr2;
  input wire [RDQ_DATA_W-1:0] rf_rdata0;
  input wire [RDQ_DATA_W-1:0] rf_rdata1;
  input wire [RDQ_DATA_W-1:0] rf_rdata2;
  input wire [RDQ_PAR_W-1:0] rf_rpar0;
  input wire [RDQ_PAR_W-1:0] rf_rpar1;
  input wire [RDQ_PAR_W-1:0] rf_rpar2;
  output wire rf_wen0;
  output wire [RDQ_REG_W-1:0] rf_waddr0;
  output wire [RDQ_DATA_W-1:0] rf_wdata0;
  output wire [RDQ_PAR_W-1:0] rf_wpar0;
  output wire rf_wen1;
  output wire [RDQ_REG_W-1:0] rf_waddr1;
  output wire [RDQ_DATA_W-1:0] rf_wdata1;
  output wire [RDQ_PAR_W-1:0] rf_wpar1;

  // Control line
  output wire iss_valid_e1;
  output wire iss_valid_e2;
  output wire iss_valid_e3;
  output wire iss_valid_e4;
  output wire iss_valid_e5;
  output wire iss_valid_e6;
  output wire iss_valid_e7;
  output wire iss_valid_e8;
  output wire [RDQ_OPC_W-1:0] iss_opcode_e1;
  output wire [RDQ_OPC_W-1:0] iss_opcode_e2;
  output wire [RDQ_OPC_W-1:0] iss_opcode_e3;
  output wire [RDQ_OPC_W-1:0] iss_opcode_e4;
  output wire [RDQ_OPC_W-1:0] iss_opcode_e5;
  output wire [RDQ_OPC_W-1:0] iss_opcode_e6;
  output wire [RDQ_OPC_W-1:0] iss_opcode_e7;
  output wire [RDQ_OPC_W-1:0] iss_opcode_e8;
  output wire [RDQ_FMT_W-1:0] iss_format_e1;
  output wire [RDQ_FMT_W-1:0] iss_format_e2;
  output wire [RDQ_FMT_W-1:0] iss_format_e3;
  output wire [RDQ_FMT_W-1:0] iss_format_e4;
  output wire [RDQ_FMT_W-1:0] iss_format_e5;
  output wire [RDQ_FMT_W-1:0] iss_format_e6;
  output wire [RDQ_FMT_W-1:0] iss_format_e7;
  output wire [RDQ_FMT_W-1:0] iss_format_e8;
  output wire [RDQ_RM_W-1:0] iss_rm_e1;
  output wire [RDQ_RM_W-1:0] iss_rm_e2;
  output wire [RDQ_RM_W-1:0] iss_rm_e3;
  output wire [RDQ_RM_W-1:0] iss_rm_e4;
  output wire [RDQ_RM_W-1:0] iss_rm_e5;
  output wire [RDQ_RM_W-1:0] iss_rm_e6;
  output wire [RDQ_RM_W-1:0] iss_rm_e7;
  output wire [RDQ_RM_W-1:0] iss_rm_e8;

  // E1 input flops
  output wire [RDQ_DATA_W-1:0] iss_src0_e1;
  output wire [RDQ_DATA_W-1:0] iss_src1_e1;
  output wire [RDQ_DATA_W-1:0] iss_src2_e1;
  output wire [RDQ_HOST_W-1:0] iss_host_e1;
  output wire [RDQ_HOST_W-1:0] iss_host_e2;

  // E8 result of the pipeline
  input wire [RDQ_DATA_W-1:0] pak_data_e8;
  input wire [RDQ_FLAG_W-1:0] pak_flags_e8;

  // Residue check results
  input wire [RDQ_CHK_W-1:0] eng_chk_e6;
  input wire add_chk_e8;

  // Engines
  output wire iss_flush;
  output wire iss_div_cancel;
  output wire [RDQ_FLAG_W-1:0] iss_trap_enables;
  input wire div_ec_valid;
  input wire div_ec_ok;

  // Memory queues
  output wire iss_ld_alloc;
  output wire [RDQ_CB_IDX_W-1:0] iss_ld_index;
  output wire [RDQ_ADDR_W-1:0] iss_ld_addr;
  output wire [RDQ_MSIZE_W-1:0] iss_ld_size;
  output wire iss_st_alloc;
  output wire [RDQ_ADDR_W-1:0] iss_st_addr;
  output wire [RDQ_MSIZE_W-1:0] iss_st_size;
  output wire iss_st_commit;
  output wire [RDQ_DATA_W-1:0] iss_st_data;
  output wire [RDQ_PAR_W-1:0] iss_st_par;
  input wire rf_lq_full;
  input wire rf_sq_full;
  input wire rf_st_accept;
  input wire rf_st_error;

  // Registered load response
  input wire ldq_wb_valid;
  input wire [RDQ_CB_IDX_W-1:0] ldq_wb_index;
  input wire [RDQ_DATA_W-1:0] ldq_wb_data;
  input wire ldq_wb_error;
  input wire [RDQ_PAR_W-1:0] ldq_wb_par;

  // Observation
  output wire iss_obs_is_fire;
  output wire [RDQ_TAG_W-1:0] iss_obs_is_tag;
  output wire iss_obs_wb_fire;
  output wire [RDQ_TAG_W-1:0] iss_obs_wb_tag;
  output wire iss_obs_dwb_fire;
  output wire [RDQ_TAG_W-1:0] iss_obs_dwb_tag;
  output wire iss_obs_lwb_fire;
  output wire [RDQ_TAG_W-1:0] iss_obs_lwb_tag;
  output wire iss_obs_stall_struct;

  // --------------------------------------------------------------------------
  // Declarations
  // --------------------------------------------------------------------------
  wire                              iss_fire_is;
  wire                              iss_flush_cm;
  wire                              iss_commit_cm;
  wire                              iss_early_cm;
  wire                              iss_iq_hold;
  wire                              iss_trap_pending_q;
  wire                              iss_stall_struct_is;
  wire [             RDQ_REG_W-1:0] iss_reg0_is;
  wire                              iss_retire_cm;
  wire                              iss_trap_cm;
  wire [           RDQ_CAUSE_W-1:0] iss_cause_cm;
  wire [            RDQ_FLAG_W-1:0] iss_report_flags_cm;
  wire                              iss_placeholder_cm;
  wire [            RDQ_HOST_W-1:0] iss_host_cm;

  wire                              iq_valid;
  wire [             RDQ_OPC_W-1:0] iq_opcode;
  wire [             RDQ_FMT_W-1:0] iq_format;
  wire [              RDQ_RM_W-1:0] iq_rm;
  wire [             RDQ_REG_W-1:0] iq_src0;
  wire [             RDQ_REG_W-1:0] iq_src1;
  wire [             RDQ_REG_W-1:0] iq_src2;
  wire [             RDQ_REG_W-1:0] iq_dst;
  wire [             RDQ_TAG_W-1:0] iq_tag;
  wire [            RDQ_HOST_W-1:0] iq_host;
  wire [                       1:0] iq_host_par;

  wire                              dec_trap_ill;
  wire                              dec_arith;
  wire                              dec_pass;
  wire                              dec_write_reg;
  wire                              dec_host_result;
  wire                              dec_use_src0;
  wire                              dec_use_src1;
  wire                              dec_use_src2;
  wire                              dec_dst_as_src0;
  wire                              dec_rdcr;
  wire                              dec_wrcr;
  wire                              dec_load;
  wire                              dec_store;
  wire [           RDQ_MSIZE_W-1:0] dec_msize;
  wire                              dec_bmul;
  wire                              dec_dmul;
  wire                              dec_div;
  wire                              dec_engine;
  wire                              dec_xcv;
  wire [               ISS_K_W-1:0] dec_engine_k;
  wire [              RDQ_RM_W-1:0] dec_rm_resolved;

  wire [            RDQ_HOST_W-1:0] cr_value;
  wire [            RDQ_FLAG_W-1:0] cr_enables;
  wire [              RDQ_RM_W-1:0] cr_rm;

  wire                              sb_pending0;
  wire                              sb_pending1;
  wire                              sb_pending2;
  wire [          RDQ_CB_IDX_W-1:0] sb_producer0;
  wire [          RDQ_CB_IDX_W-1:0] sb_producer1;
  wire [          RDQ_CB_IDX_W-1:0] sb_producer2;
  wire                              sb_div0;
  wire                              sb_div1;
  wire                              sb_div2;

  wire [          RDQ_CB_IDX_W-1:0] cb_tail;
  wire                              cb_full;
  wire                              cb_empty;
  wire [             RDQ_TAG_W-1:0] cb_pipe_tag;
  wire [             RDQ_TAG_W-1:0] cb_load_tag;
  wire                              cb_pipe_wb;
  wire                              cb_read_done0;
  wire                              cb_read_done1;
  wire                              cb_read_done2;
  wire [            RDQ_DATA_W-1:0] cb_read_data0;
  wire [            RDQ_DATA_W-1:0] cb_read_data1;
  wire [            RDQ_DATA_W-1:0] cb_read_data2;
  wire [             RDQ_PAR_W-1:0] cb_read_par0;
  wire [             RDQ_PAR_W-1:0] cb_read_par1;
  wire [             RDQ_PAR_W-1:0] cb_read_par2;
  wire [             RDQ_PAR_W-1:0] cb_head_par;
  wire                              cb_head_error;
  wire [            RDQ_PSRC_W-1:0] cb_head_psrc;
  wire [             RDQ_CHK_W-1:0] cb_head_chk;
  wire                              iss_check_is;
  wire [             RDQ_PSRC_S2:0] iss_psrc_e2;
  wire [          RDQ_CB_DEPTH-1:0] cb_head_onehot;
  wire                              cb_head_ready;
  wire                              cb_head_trap;
  wire                              cb_head_ready_trap;
  wire                              cb_head_ready_write;
  wire [             RDQ_TAG_W-1:0] cb_head_tag;
  wire [             RDQ_REG_W-1:0] cb_head_dst;
  wire                              cb_head_host_result;
  wire                              cb_head_ill;
  wire                              cb_head_load_error;
  wire                              cb_head_rdcr;
  wire                              cb_head_wrcr;
  wire                              cb_head_store;
  wire                              cb_head_early;
  wire [            RDQ_DATA_W-1:0] cb_head_data;
  wire [            RDQ_FLAG_W-1:0] cb_head_flags;

  wire [          RDQ_LAT_PIPE-1:0] ctl_valid_all;
  wire [RDQ_LAT_PIPE*RDQ_OPC_W-1:0] ctl_opcode_all;
  wire [RDQ_LAT_PIPE*RDQ_FMT_W-1:0] ctl_format_all;
  wire [ RDQ_LAT_PIPE*RDQ_RM_W-1:0] ctl_rm_all;
  wire [          RDQ_CB_IDX_W-1:0] ctl_index_e2;
  wire [          RDQ_CB_IDX_W-1:0] ctl_index_e8;
  wire [             RDQ_CHK_W-1:0] ctl_chk_e8;
  wire                              ctl_arith_e8;
  wire                              ctl_pass_e8;
  wire                              ctl_div_e8;
  wire [            RDQ_DATA_W-1:0] ctl_pass_data_e8;
  wire [             RDQ_PAR_W-1:0] ctl_pass_par_e8;
  wire [             RDQ_PAR_W-1:0] iss_par0_e1;
  wire [                       1:0] iss_host_par_e1;

  wire                              slot_pipe_busy;
  wire                              slot_engine_busy;
  wire                              slot_bmul_busy;
  wire                              slot_dmul_busy;
  wire                              slot_div_busy;
  wire                              slot_inject;
  wire                              slot_inject_div;
  wire [             RDQ_OPC_W-1:0] slot_inject_opcode;
  wire [             RDQ_FMT_W-1:0] slot_inject_format;
  wire [              RDQ_RM_W-1:0] slot_inject_rm;
  wire [          RDQ_CB_IDX_W-1:0] slot_inject_index;

  wire [          RDQ_CB_IDX_W-1:0] div_index;
  wire [             RDQ_TAG_W-1:0] div_tag;
  wire [             RDQ_REG_W-1:0] div_dst;
  wire [          RDQ_RQ_IDX_W-1:0] div_report;
  wire                              div_early;
  wire                              div_mark;
  wire                              div_owns_dst;
  wire                              div_write;

  wire                              rq_full;
  wire [          RDQ_RQ_IDX_W-1:0] rq_push_index;

  // --------------------------------------------------------------------------
  // Issue queue
  // --------------------------------------------------------------------------
  rdq_iss_iq u_iq (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue_valid (issue_valid),
      .issue_ready (issue_ready),
      .issue_opcode(issue_opcode),
      .issue_format(issue_format),
      .issue_rm    (issue_rm),
      .issue_src0  (issue_src0),
      .issue_src1  (issue_src1),
      .issue_src2  (issue_src2),
      .issue_dst   (issue_dst),
      .issue_tag   (issue_tag),
      .issue_host  (issue_host),
      .iq_pop      (iss_fire_is),
      .iq_flush    (iss_flush_cm),
      .iq_hold     (iss_iq_hold),
      .iq_valid    (iq_valid),
      .iq_opcode   (iq_opcode),
      .iq_format   (iq_format),
      .iq_rm       (iq_rm),
      .iq_src0     (iq_src0),
      .iq_src1     (iq_src1),
      .iq_src2     (iq_src2),
      .iq_dst      (iq_dst),
      .iq_tag      (iq_tag),
      .iq_host     (iq_host),
      .iq_host_par (iq_host_par)
  );

  // --------------------------------------------------------------------------
  // Decode
  // --------------------------------------------------------------------------
  rdq_iss_dec u_dec (
      .dec_opcode     (iq_opcode),
      .dec_format     (iq_format),
      .dec_rm         (iq_rm),
      .dec_host_rm    (iq_host[RDQ_CR_RM_HI:RDQ_CR_RM_LO]),
      .dec_host_low   (iq_host[ISS_ADDR_LOW-1:0]),
      .cr_rm          (cr_rm),
      .dec_trap_ill   (dec_trap_ill),
      .dec_arith      (dec_arith),
      .dec_pass       (dec_pass),
      .dec_write_reg  (dec_write_reg),
      .dec_host_result(dec_host_result),
      .dec_use_src0   (dec_use_src0),
      .dec_use_src1   (dec_use_src1),
      .dec_use_src2   (dec_use_src2),
      .dec_dst_as_src0(dec_dst_as_src0),
      .dec_rdcr       (dec_rdcr),
      .dec_wrcr       (dec_wrcr),
      .dec_load       (dec_load),
      .dec_store      (dec_store),
      .dec_msize      (dec_msize),
      .dec_bmul       (dec_bmul),
      .dec_dmul       (dec_dmul),
      .dec_div        (dec_div),
      .dec_engine     (dec_engine),
      .dec_xcv        (dec_xcv),
      .dec_engine_k   (dec_engine_k),
      .dec_rm_resolved(dec_rm_resolved)
  );

  // --------------------------------------------------------------------------
  // Results at E8
  // --------------------------------------------------------------------------
  // E8 result, also forwarded
  wire [RDQ_DATA_W-1:0] iss_data_e8 = ctl_pass_e8 ? ctl_pass_data_e8 : pak_data_e8;
  wire [RDQ_FLAG_W-1:0] iss_flags_e8 = ctl_arith_e8 ? pak_flags_e8 : {RDQ_FLAG_W{1'b0}};

  // Divide result at E8. An early-committed divide no longer owns its
  // entry, so it writes the register file instead and is forwarded to the
  // registers that wait for the divide engine.
  wire iss_div_e8 = iss_valid_e8 && ctl_div_e8;
  wire iss_div_early_e8 = iss_div_e8 && div_early;

  assign cb_pipe_wb = iss_valid_e8 && !iss_div_early_e8;

  // Parity of the E8 result, and its check mask
  // A pass-through result keeps the parity carried from its source, so a
  // fault on the pass line is found by the next check of the value.
  reg [RDQ_PAR_W-1:0] iss_pak_par_e8;
  integer word;

  always @(*) begin
    for (word = 0; word < RDQ_PAR_W; word = word + 1) begin
      iss_pak_par_e8[word] = ^pak_data_e8[word*RDQ_WORD_W+:RDQ_WORD_W];
    end
  end

  wire [RDQ_PAR_W-1:0] iss_par_e8 = ctl_pass_e8 ? ctl_pass_par_e8 : iss_pak_par_e8;

  wire [RDQ_CHK_W-1:0] iss_chk_e8 = ctl_chk_e8 |
      ({{(RDQ_CHK_W - 1) {1'b0}}, add_chk_e8} << RDQ_CHK_ADD);

  // --------------------------------------------------------------------------
  // Deferred errors
  // --------------------------------------------------------------------------
  // An early-committed divide with a failed check, or a committed store
  // whose data the register file found bad, dropped or still offered. Both
  // are found after commit, so the trap is taken in this cycle behind the
  // report already queued. rf_st_error comes from flops and is taken
  // without rf_st_accept, which depends on mreq_ready in the same cycle.
  wire iss_div_error_e8 = iss_div_early_e8 && |iss_chk_e8;
  wire iss_st_error = rf_st_error;
  wire iss_defer_cm = iss_div_error_e8 || iss_st_error;

  // --------------------------------------------------------------------------
  // Operand select and issue decision
  // --------------------------------------------------------------------------
  rdq_iss_is u_is (
      .clk                (clk),
      .rst_n              (rst_n),
      .iq_valid           (iq_valid),
      .iq_opcode          (iq_opcode),
      .iq_format          (iq_format),
      .iq_src0            (iq_src0),
      .iq_dst             (iq_dst),
      .iq_host            (iq_host),
      .iq_host_par        (iq_host_par),
      .dec_use_src0       (dec_use_src0),
      .dec_use_src1       (dec_use_src1),
      .dec_use_src2       (dec_use_src2),
      .dec_dst_as_src0    (dec_dst_as_src0),
      .dec_wrcr           (dec_wrcr),
      .dec_load           (dec_load),
      .dec_store          (dec_store),
      .dec_msize          (dec_msize),
      .dec_bmul           (dec_bmul),
      .dec_dmul           (dec_dmul),
      .dec_div            (dec_div),
      .dec_engine         (dec_engine),
      .iss_reg0_is        (iss_reg0_is),
      .rf_rdata0          (rf_rdata0),
      .rf_rdata1          (rf_rdata1),
      .rf_rdata2          (rf_rdata2),
      .rf_rpar0           (rf_rpar0),
      .rf_rpar1           (rf_rpar1),
      .rf_rpar2           (rf_rpar2),
      .sb_pending0        (sb_pending0),
      .sb_pending1        (sb_pending1),
      .sb_pending2        (sb_pending2),
      .sb_producer0       (sb_producer0),
      .sb_producer1       (sb_producer1),
      .sb_producer2       (sb_producer2),
      .sb_div0            (sb_div0),
      .sb_div1            (sb_div1),
      .sb_div2            (sb_div2),
      .cb_read_done0      (cb_read_done0),
      .cb_read_done1      (cb_read_done1),
      .cb_read_done2      (cb_read_done2),
      .cb_read_data0      (cb_read_data0),
      .cb_read_data1      (cb_read_data1),
      .cb_read_data2      (cb_read_data2),
      .cb_read_par0       (cb_read_par0),
      .cb_read_par1       (cb_read_par1),
      .cb_read_par2       (cb_read_par2),
      .cb_pipe_wb         (cb_pipe_wb),
      .ctl_index_e8       (ctl_index_e8),
      .iss_data_e8        (iss_data_e8),
      .iss_par_e8         (iss_par_e8),
      .iss_div_early_e8   (iss_div_early_e8),
      .ldq_wb_valid       (ldq_wb_valid),
      .ldq_wb_index       (ldq_wb_index),
      .ldq_wb_data        (ldq_wb_data),
      .ldq_wb_par         (ldq_wb_par),
      .cb_tail            (cb_tail),
      .cb_full            (cb_full),
      .cb_empty           (cb_empty),
      .slot_pipe_busy     (slot_pipe_busy),
      .slot_engine_busy   (slot_engine_busy),
      .slot_bmul_busy     (slot_bmul_busy),
      .slot_dmul_busy     (slot_dmul_busy),
      .slot_div_busy      (slot_div_busy),
      .rf_lq_full         (rf_lq_full),
      .rf_sq_full         (rf_sq_full),
      .iss_trap_pending_q (iss_trap_pending_q),
      .iss_trap_take_cm   (iss_flush_cm),
      .iss_commit_cm      (iss_commit_cm),
      .cb_head_wrcr       (cb_head_wrcr),
      .iss_fire_is        (iss_fire_is),
      .iss_stall_struct_is(iss_stall_struct_is),
      .iss_ld_alloc       (iss_ld_alloc),
      .iss_ld_index       (iss_ld_index),
      .iss_ld_addr        (iss_ld_addr),
      .iss_ld_size        (iss_ld_size),
      .iss_st_alloc       (iss_st_alloc),
      .iss_st_addr        (iss_st_addr),
      .iss_st_size        (iss_st_size),
      .iss_src0_e1        (iss_src0_e1),
      .iss_src1_e1        (iss_src1_e1),
      .iss_src2_e1        (iss_src2_e1),
      .iss_host_e1        (iss_host_e1),
      .iss_par0_e1        (iss_par0_e1),
      .iss_host_par_e1    (iss_host_par_e1),
      .iss_check_is       (iss_check_is),
      .iss_psrc_e2        (iss_psrc_e2)
  );

  assign rf_raddr0 = iss_reg0_is;
  assign rf_raddr1 = iq_src1;
  assign rf_raddr2 = iq_src2;

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  rdq_iss_sb u_sb (
      .clk           (clk),
      .rst_n         (rst_n),
      .sb_set        (iss_fire_is && dec_write_reg),
      .sb_set_reg    (iq_dst),
      .sb_set_index  (cb_tail),
      .sb_clear      (rf_wen0),
      .sb_clear_reg  (cb_head_dst),
      .sb_clear_head (cb_head_onehot),
      .sb_flush      (iss_flush_cm),
      .sb_convert    (iss_early_cm),
      .sb_div_done   (iss_div_early_e8),
      .sb_restore    (iss_flush_cm && div_owns_dst && !iss_div_early_e8),
      .sb_restore_reg(div_dst),
      .sb_query_reg0 (iss_reg0_is),
      .sb_query_reg1 (iq_src1),
      .sb_query_reg2 (iq_src2),
      .sb_pending0   (sb_pending0),
      .sb_pending1   (sb_pending1),
      .sb_pending2   (sb_pending2),
      .sb_producer0  (sb_producer0),
      .sb_producer1  (sb_producer1),
      .sb_producer2  (sb_producer2),
      .sb_div0       (sb_div0),
      .sb_div1       (sb_div1),
      .sb_div2       (sb_div2)
  );

  // --------------------------------------------------------------------------
  // Engine E4 slots
  // --------------------------------------------------------------------------
  rdq_iss_slot u_slot (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot_flush        (iss_flush_cm),
      .slot_keep_div     (div_early),
      .slot_reserve      (iss_fire_is && dec_engine),
      .slot_bmul         (dec_bmul),
      .slot_dmul         (dec_dmul),
      .slot_div          (dec_div),
      .slot_xcv          (dec_xcv),
      .slot_k            (dec_engine_k),
      .slot_opcode       (iq_opcode),
      .slot_format       (iq_format),
      .slot_rm           (dec_rm_resolved),
      .slot_index        (cb_tail),
      .slot_pipe_busy    (slot_pipe_busy),
      .slot_engine_busy  (slot_engine_busy),
      .slot_bmul_busy    (slot_bmul_busy),
      .slot_dmul_busy    (slot_dmul_busy),
      .slot_div_busy     (slot_div_busy),
      .slot_inject       (slot_inject),
      .slot_inject_div   (slot_inject_div),
      .slot_inject_opcode(slot_inject_opcode),
      .slot_inject_format(slot_inject_format),
      .slot_inject_rm    (slot_inject_rm),
      .slot_inject_index (slot_inject_index)
  );

  // --------------------------------------------------------------------------
  // Divide in flight
  // --------------------------------------------------------------------------
  rdq_iss_div u_div (
      .clk              (clk),
      .rst_n            (rst_n),
      .div_issue        (iss_fire_is && dec_div),
      .div_issue_index  (cb_tail),
      .div_issue_tag    (iq_tag),
      .div_trap         (iss_flush_cm),
      .div_ec_valid     (div_ec_valid),
      .div_ec_ok        (div_ec_ok),
      .div_early_commit (iss_early_cm),
      .div_commit_dst   (cb_head_dst),
      .div_commit_report(rq_push_index),
      .div_finish       (iss_div_e8),
      .div_port0_write  (rf_wen0),
      .div_port0_addr   (rf_waddr0),
      .div_index        (div_index),
      .div_tag          (div_tag),
      .div_dst          (div_dst),
      .div_report       (div_report),
      .div_early        (div_early),
      .div_mark         (div_mark),
      .div_cancel       (iss_div_cancel),
      .div_owns_dst     (div_owns_dst),
      .div_write        (div_write)
  );

  assign iss_flush        = iss_flush_cm;
  assign iss_trap_enables = cr_enables;

  // Register write port 1
  assign rf_wen1          = div_write;
  assign rf_waddr1        = div_dst;
  assign rf_wdata1        = iss_data_e8;
  assign rf_wpar1         = iss_par_e8 ^ {RDQ_PAR_W{iss_div_error_e8}};

  // --------------------------------------------------------------------------
  // Control line
  // --------------------------------------------------------------------------
  rdq_iss_ctl u_ctl (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_flush        (iss_flush_cm),
      .ctl_keep_div     (div_early),
      .ctl_issue        (iss_fire_is && !dec_trap_ill && !dec_load),
      .ctl_engine       (dec_engine),
      .ctl_div          (dec_div),
      .ctl_opcode       (iq_opcode),
      .ctl_format       (iq_format),
      .ctl_rm           (dec_rm_resolved),
      .ctl_index        (cb_tail),
      .ctl_arith        (dec_arith),
      .ctl_pass         (dec_pass),
      .ctl_inject       (slot_inject),
      .ctl_inject_div   (slot_inject_div),
      .ctl_inject_opcode(slot_inject_opcode),
      .ctl_inject_format(slot_inject_format),
      .ctl_inject_rm    (slot_inject_rm),
      .ctl_inject_index (slot_inject_index),
      .ctl_src0_e1      (iss_src0_e1),
      .ctl_src1_e1      (iss_src1_e1),
      .ctl_host_e1      (iss_host_e1),
      .ctl_host_e2      (iss_host_e2),
      .ctl_par0_e1      (iss_par0_e1),
      .ctl_host_par_e1  (iss_host_par_e1),
      .ctl_chk_e6       (eng_chk_e6),
      .ctl_valid_all    (ctl_valid_all),
      .ctl_opcode_all   (ctl_opcode_all),
      .ctl_format_all   (ctl_format_all),
      .ctl_rm_all       (ctl_rm_all),
      .ctl_index_e2     (ctl_index_e2),
      .ctl_index_e8     (ctl_index_e8),
      .ctl_chk_e8       (ctl_chk_e8),
      .ctl_arith_e8     (ctl_arith_e8),
      .ctl_pass_e8      (ctl_pass_e8),
      .ctl_div_e8       (ctl_div_e8),
      .ctl_pass_data_e8 (ctl_pass_data_e8),
      .ctl_pass_par_e8  (ctl_pass_par_e8)
  );

  // Stage outputs
  assign iss_valid_e1 = ctl_valid_all[0];
  assign iss_valid_e2 = ctl_valid_all[1];
  assign iss_valid_e3 = ctl_valid_all[2];
  assign iss_valid_e4 = ctl_valid_all[3];
  assign iss_valid_e5 = ctl_valid_all[4];
  assign iss_valid_e6 = ctl_valid_all[5];
  assign iss_valid_e7 = ctl_valid_all[6];
  assign iss_valid_e8 = ctl_valid_all[7];
  assign iss_opcode_e1 = ctl_opcode_all[0*RDQ_OPC_W+:RDQ_OPC_W];
  assign iss_opcode_e2 = ctl_opcode_all[1*RDQ_OPC_W+:RDQ_OPC_W];
  assign iss_opcode_e3 = ctl_opcode_all[2*RDQ_OPC_W+:RDQ_OPC_W];
  assign iss_opcode_e4 = ctl_opcode_all[3*RDQ_OPC_W+:RDQ_OPC_W];
  assign iss_opcode_e5 = ctl_opcode_all[4*RDQ_OPC_W+:RDQ_OPC_W];
  assign iss_opcode_e6 = ctl_opcode_all[5*RDQ_OPC_W+:RDQ_OPC_W];
  assign iss_opcode_e7 = ctl_opcode_all[6*RDQ_OPC_W+:RDQ_OPC_W];
  assign iss_opcode_e8 = ctl_opcode_all[7*RDQ_OPC_W+:RDQ_OPC_W];
  assign iss_format_e1 = ctl_format_all[0*RDQ_FMT_W+:RDQ_FMT_W];
  assign iss_format_e2 = ctl_format_all[1*RDQ_FMT_W+:RDQ_FMT_W];
  assign iss_format_e3 = ctl_format_all[2*RDQ_FMT_W+:RDQ_FMT_W];
  assign iss_format_e4 = ctl_format_all[3*RDQ_FMT_W+:RDQ_FMT_W];
  assign iss_format_e5 = ctl_format_all[4*RDQ_FMT_W+:RDQ_FMT_W];
  assign iss_format_e6 = ctl_format_all[5*RDQ_FMT_W+:RDQ_FMT_W];
  assign iss_format_e7 = ctl_format_all[6*RDQ_FMT_W+:RDQ_FMT_W];
  assign iss_format_e8 = ctl_format_all[7*RDQ_FMT_W+:RDQ_FMT_W];
  assign iss_rm_e1 = ctl_rm_all[0*RDQ_RM_W+:RDQ_RM_W];
  assign iss_rm_e2 = ctl_rm_all[1*RDQ_RM_W+:RDQ_RM_W];
  assign iss_rm_e3 = ctl_rm_all[2*RDQ_RM_W+:RDQ_RM_W];
  assign iss_rm_e4 = ctl_rm_all[3*RDQ_RM_W+:RDQ_RM_W];
  assign iss_rm_e5 = ctl_rm_all[4*RDQ_RM_W+:RDQ_RM_W];
  assign iss_rm_e6 = ctl_rm_all[5*RDQ_RM_W+:RDQ_RM_W];
  assign iss_rm_e7 = ctl_rm_all[6*RDQ_RM_W+:RDQ_RM_W];
  assign iss_rm_e8 = ctl_rm_all[7*RDQ_RM_W+:RDQ_RM_W];

  // --------------------------------------------------------------------------
  // Completion buffer
  // --------------------------------------------------------------------------
  rdq_iss_cb u_cb (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cb_flush            (iss_flush_cm),
      .cb_alloc            (iss_fire_is),
      .cb_alloc_tag        (iq_tag),
      .cb_alloc_dst        (iq_dst),
      .cb_alloc_write_reg  (dec_write_reg),
      .cb_alloc_host_result(dec_host_result),
      .cb_alloc_ill        (dec_trap_ill),
      .cb_alloc_rdcr       (dec_rdcr),
      .cb_alloc_wrcr       (dec_wrcr),
      .cb_alloc_div        (dec_div),
      .cb_alloc_store      (dec_store),
      .cb_alloc_checked    (iss_check_is),
      .cb_tail             (cb_tail),
      .cb_full             (cb_full),
      .cb_empty            (cb_empty),
      .cb_pipe_wb          (cb_pipe_wb),
      .cb_pipe_index       (ctl_index_e8),
      .cb_pipe_data        (iss_data_e8),
      .cb_pipe_flags       (iss_flags_e8),
      .cb_pipe_par         (iss_par_e8),
      .cb_pipe_chk         (iss_chk_e8),
      .cb_pipe_tag         (cb_pipe_tag),
      .cb_early_mark       (div_mark),
      .cb_early_index      (div_index),
      .cb_div_arriving     (iss_div_e8),
      .ldq_wb_valid        (ldq_wb_valid),
      .ldq_wb_index        (ldq_wb_index),
      .ldq_wb_data         (ldq_wb_data),
      .ldq_wb_error        (ldq_wb_error),
      .ldq_wb_par          (ldq_wb_par),
      .cb_load_tag         (cb_load_tag),
      .cb_e1_write         (iss_valid_e2),
      .cb_e1_index         (ctl_index_e2),
      .cb_e1_psrc          (iss_psrc_e2),
      .cb_read_index0      (sb_producer0),
      .cb_read_index1      (sb_producer1),
      .cb_read_index2      (sb_producer2),
      .cb_read_done0       (cb_read_done0),
      .cb_read_done1       (cb_read_done1),
      .cb_read_done2       (cb_read_done2),
      .cb_read_data0       (cb_read_data0),
      .cb_read_data1       (cb_read_data1),
      .cb_read_data2       (cb_read_data2),
      .cb_read_par0        (cb_read_par0),
      .cb_read_par1        (cb_read_par1),
      .cb_read_par2        (cb_read_par2),
      .cb_commit           (iss_commit_cm),
      .cb_trap_enables     (cr_enables),
      .cb_rdcr_hold        (div_early),
      .cb_head_onehot      (cb_head_onehot),
      .cb_head_ready       (cb_head_ready),
      .cb_head_trap        (cb_head_trap),
      .cb_head_ready_trap  (cb_head_ready_trap),
      .cb_head_ready_write (cb_head_ready_write),
      .cb_head_tag         (cb_head_tag),
      .cb_head_dst         (cb_head_dst),
      .cb_head_host_result (cb_head_host_result),
      .cb_head_ill         (cb_head_ill),
      .cb_head_load_error  (cb_head_load_error),
      .cb_head_rdcr        (cb_head_rdcr),
      .cb_head_wrcr        (cb_head_wrcr),
      .cb_head_store       (cb_head_store),
      .cb_head_early       (cb_head_early),
      .cb_head_data        (cb_head_data),
      .cb_head_flags       (cb_head_flags),
      .cb_head_par         (cb_head_par),
      .cb_head_error       (cb_head_error),
      .cb_head_psrc        (cb_head_psrc),
      .cb_head_chk         (cb_head_chk)
  );

  // --------------------------------------------------------------------------
  // Commit and traps
  // --------------------------------------------------------------------------
  rdq_iss_cm u_cm (
      .clk                (clk),
      .rst_n              (rst_n),
      .cb_head_ready      (cb_head_ready),
      .cb_head_trap       (cb_head_trap),
      .cb_head_ready_trap (cb_head_ready_trap),
      .cb_head_ready_write(cb_head_ready_write),
      .cb_head_dst        (cb_head_dst),
      .cb_head_host_result(cb_head_host_result),
      .cb_head_ill        (cb_head_ill),
      .cb_head_load_error (cb_head_load_error),
      .cb_head_rdcr       (cb_head_rdcr),
      .cb_head_store      (cb_head_store),
      .cb_head_early      (cb_head_early),
      .cb_head_data       (cb_head_data),
      .cb_head_flags      (cb_head_flags),
      .cb_head_error      (cb_head_error),
      .cb_head_psrc       (cb_head_psrc),
      .cb_head_chk        (cb_head_chk),
      .iss_defer_cm       (iss_defer_cm),
      .rq_full            (rq_full),
      .cr_value           (cr_value),
      .cr_enables         (cr_enables),
      .trap_ack           (trap_ack),
      .iss_commit_cm      (iss_commit_cm),
      .iss_early_cm       (iss_early_cm),
      .iss_retire_cm      (iss_retire_cm),
      .iss_trap_cm        (iss_trap_cm),
      .iss_flush_cm       (iss_flush_cm),
      .iss_trap_pending_q (iss_trap_pending_q),
      .iss_iq_hold        (iss_iq_hold),
      .iss_cause_cm       (iss_cause_cm),
      .iss_report_flags_cm(iss_report_flags_cm),
      .iss_placeholder_cm (iss_placeholder_cm),
      .iss_host_cm        (iss_host_cm),
      .iss_st_commit      (iss_st_commit),
      .iss_st_data        (iss_st_data),
      .rf_wen0            (rf_wen0),
      .rf_waddr0          (rf_waddr0),
      .rf_wdata0          (rf_wdata0)
  );

  assign rf_wpar0   = cb_head_par;
  assign iss_st_par = cb_head_par;

  // --------------------------------------------------------------------------
  // Control register
  // --------------------------------------------------------------------------
  // A finishing early-committed divide and a commit can both add flags in
  // one cycle. A divide with a failed check adds none.
  wire iss_div_flags_e8 = iss_div_early_e8 && !iss_div_error_e8;
  wire [RDQ_FLAG_W-1:0] iss_sticky_flags = (cb_head_flags & {RDQ_FLAG_W{iss_retire_cm}}) |
      (iss_flags_e8 & {RDQ_FLAG_W{iss_div_flags_e8}});

  rdq_iss_cr u_cr (
      .clk            (clk),
      .rst_n          (rst_n),
      .cr_sticky      (iss_retire_cm || iss_div_flags_e8),
      .cr_sticky_flags(iss_sticky_flags),
      .cr_write       (iss_retire_cm && cb_head_wrcr),
      .cr_write_value (cb_head_data[RDQ_HOST_W-1:0]),
      .cr_value       (cr_value),
      .cr_enables     (cr_enables),
      .cr_rm          (cr_rm)
  );

  // --------------------------------------------------------------------------
  // Report queue
  // --------------------------------------------------------------------------
  rdq_iss_rq u_rq (
      .clk            (clk),
      .rst_n          (rst_n),
      .rq_push        (iss_commit_cm),
      .rq_push_tag    (cb_head_tag),
      .rq_push_flags  (iss_report_flags_cm),
      .rq_push_trap   (iss_trap_cm),
      .rq_push_cause  (iss_cause_cm),
      .rq_push_host   (iss_host_cm),
      .rq_push_pending(iss_placeholder_cm),
      .rq_push_store  (cb_head_store),
      .rq_push_index  (rq_push_index),
      .rq_fill        (iss_div_early_e8),
      .rq_fill_index  (div_report),
      .rq_fill_flags  (iss_flags_e8),
      .rq_fill_chk    (iss_chk_e8),
      .rq_store_fill  (rf_st_accept),
      .rq_store_error (rf_st_error),
      .rq_full        (rq_full),
      .retire_valid   (retire_valid),
      .retire_ready   (retire_ready),
      .retire_tag     (retire_tag),
      .retire_flags   (retire_flags),
      .retire_trap    (retire_trap),
      .retire_cause   (retire_cause),
      .retire_host    (retire_host)
  );

  // --------------------------------------------------------------------------
  // Observation
  // --------------------------------------------------------------------------
  assign iss_obs_is_fire = iss_fire_is;
  assign iss_obs_is_tag = iq_tag;
  assign iss_obs_wb_fire = iss_valid_e8 && !ctl_div_e8 && !iss_flush_cm;
  assign iss_obs_wb_tag = cb_pipe_tag;
  assign iss_obs_dwb_fire = iss_div_e8 && (div_early || !iss_flush_cm);
  assign iss_obs_dwb_tag = div_tag;
  assign iss_obs_lwb_fire = ldq_wb_valid && !iss_flush_cm;
  assign iss_obs_lwb_tag = cb_load_tag;
  assign iss_obs_stall_struct = iss_stall_struct_is;

endmodule
