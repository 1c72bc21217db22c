// ============================================================================
// rdq_top.v : Rochava-DFPU top level
// ============================================================================

module rdq_top (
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
    mreq_valid,
    mreq_ready,
    mreq_write,
    mreq_size,
    mreq_addr,
    mreq_tag,
    mreq_wdata,
    mrsp_valid,
    mrsp_tag,
    mrsp_data,
    mrsp_error
);

  `include "rdq_defs.vh"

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

  // Memory port
  output wire mreq_valid;
  input wire mreq_ready;
  output wire mreq_write;
  output wire [RDQ_MSIZE_W-1:0] mreq_size;
  output wire [RDQ_ADDR_W-1:0] mreq_addr;
  output wire [RDQ_MTAG_W-1:0] mreq_tag;
  output wire [RDQ_DATA_W-1:0] mreq_wdata;
  input wire mrsp_valid;
  input wire [RDQ_MTAG_W-1:0] mrsp_tag;
  input wire [RDQ_DATA_W-1:0] mrsp_data;
  input wire mrsp_error;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  wire rst_sync_n;

  rdq_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // --------------------------------------------------------------------------
  // Nets
  // --------------------------------------------------------------------------
  // Control line
  // Every stage of the control line is brought out, and each unit takes
  // only the stages it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  wire iss_valid_e1;
  wire iss_valid_e2;
  wire iss_valid_e3;
  wire iss_valid_e4;
  wire iss_valid_e5;
  wire iss_valid_e6;
  wire iss_valid_e7;
  wire iss_valid_e8;
  wire [RDQ_OPC_W-1:0] iss_opcode_e1;
  wire [RDQ_OPC_W-1:0] iss_opcode_e2;
  wire [RDQ_OPC_W-1:0] iss_opcode_e3;
  wire [RDQ_OPC_W-1:0] iss_opcode_e4;
  wire [RDQ_OPC_W-1:0] iss_opcode_e5;
  wire [RDQ_OPC_W-1:0] iss_opcode_e6;
  wire [RDQ_OPC_W-1:0] iss_opcode_e7;
  wire [RDQ_OPC_W-1:0] iss_opcode_e8;
  wire [RDQ_FMT_W-1:0] iss_format_e1;
  wire [RDQ_FMT_W-1:0] iss_format_e2;
  wire [RDQ_FMT_W-1:0] iss_format_e3;
  wire [RDQ_FMT_W-1:0] iss_format_e4;
  wire [RDQ_FMT_W-1:0] iss_format_e5;
  wire [RDQ_FMT_W-1:0] iss_format_e6;
  wire [RDQ_FMT_W-1:0] iss_format_e7;
  wire [RDQ_FMT_W-1:0] iss_format_e8;
  wire [RDQ_RM_W-1:0] iss_rm_e1;
  wire [RDQ_RM_W-1:0] iss_rm_e2;
  wire [RDQ_RM_W-1:0] iss_rm_e3;
  wire [RDQ_RM_W-1:0] iss_rm_e4;
  wire [RDQ_RM_W-1:0] iss_rm_e5;
  wire [RDQ_RM_W-1:0] iss_rm_e6;
  wire [RDQ_RM_W-1:0] iss_rm_e7;
  wire [RDQ_RM_W-1:0] iss_rm_e8;
  /* verilator lint_on UNUSEDSIGNAL */

  // Operands
  wire [RDQ_DATA_W-1:0] iss_src0_e1;
  wire [RDQ_DATA_W-1:0] iss_src1_e1;
  wire [RDQ_DATA_W-1:0] iss_src2_e1;
  // Host data reaches the units with scaleB and the integer conversions.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RDQ_HOST_W-1:0] iss_host_e1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register file
  wire [RDQ_REG_W-1:0] rf_raddr0;
  wire [RDQ_REG_W-1:0] rf_raddr1;
  wire [RDQ_REG_W-1:0] rf_raddr2;
  wire [RDQ_DATA_W-1:0] rf_rdata0;
  wire [RDQ_DATA_W-1:0] rf_rdata1;
  wire [RDQ_DATA_W-1:0] rf_rdata2;
  wire rf_wen0;
  wire [RDQ_REG_W-1:0] rf_waddr0;
  wire [RDQ_DATA_W-1:0] rf_wdata0;
  wire rf_wen1;
  wire [RDQ_REG_W-1:0] rf_waddr1;
  wire [RDQ_DATA_W-1:0] rf_wdata1;
  wire [RDQ_PAR_W-1:0] rf_wpar0;
  wire [RDQ_PAR_W-1:0] rf_wpar1;
  wire [RDQ_PAR_W-1:0] rf_rpar0;
  wire [RDQ_PAR_W-1:0] rf_rpar1;
  wire [RDQ_PAR_W-1:0] rf_rpar2;

  // Residue check results
  wire [RDQ_CHK_W-1:0] eng_chk_e6;
  wire add_chk_e8;

  // Engine control
  wire [RDQ_HOST_W-1:0] iss_host_e2;
  // The cancel and the enables reach the divide engine once it is
  // instantiated.
  /* verilator lint_off UNUSEDSIGNAL */
  wire iss_div_cancel;
  wire [RDQ_FLAG_W-1:0] iss_trap_enables;
  /* verilator lint_on UNUSEDSIGNAL */

  // Memory queues
  wire iss_flush;
  wire iss_ld_alloc;
  wire [RDQ_CB_IDX_W-1:0] iss_ld_index;
  wire [RDQ_ADDR_W-1:0] iss_ld_addr;
  wire [RDQ_MSIZE_W-1:0] iss_ld_size;
  wire iss_st_alloc;
  wire [RDQ_ADDR_W-1:0] iss_st_addr;
  wire [RDQ_MSIZE_W-1:0] iss_st_size;
  wire iss_st_commit;
  wire [RDQ_DATA_W-1:0] iss_st_data;
  wire rf_lq_full;
  wire rf_sq_full;
  wire rf_st_accept;
  wire ldq_wb_valid;
  wire [RDQ_CB_IDX_W-1:0] ldq_wb_index;
  wire [RDQ_DATA_W-1:0] ldq_wb_data;
  wire ldq_wb_error;
  wire [RDQ_PAR_W-1:0] iss_st_par;
  wire [RDQ_PAR_W-1:0] ldq_wb_par;
  wire rf_st_error;

  // E8 result
  wire [RDQ_DATA_W-1:0] pak_data_e8;
  wire [RDQ_FLAG_W-1:0] pak_flags_e8;

  // Observation nets, read by the testbench only
  /* verilator lint_off UNUSEDSIGNAL */
  wire obs_is_fire;
  wire [RDQ_TAG_W-1:0] obs_is_tag;
  wire obs_wb_fire;
  wire [RDQ_TAG_W-1:0] obs_wb_tag;
  wire obs_stall_struct;
  wire obs_dwb_fire;
  wire [RDQ_TAG_W-1:0] obs_dwb_tag;
  wire obs_lwb_fire;
  wire [RDQ_TAG_W-1:0] obs_lwb_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Engine results into E4
  // --------------------------------------------------------------------------
  wire bmul_valid_e4;
  wire [RDQ_WIN_W-1:0] bmul_sum_e4;
  wire [RDQ_WIN_W-1:0] bmul_carry_e4;
  wire bmul_cin_e4;
  wire bmul_sticky_e4;
  wire bmul_sign_e4;
  wire [RDQ_EXP_W-1:0] bmul_exp_e4;
  wire [RDQ_EXP_W-1:0] bmul_pref_e4;
  wire bmul_spec_e4;
  wire [2:0] bmul_spec_class_e4;
  wire bmul_spec_sign_e4;
  wire [RDQ_COEF_W-1:0] bmul_spec_pay_e4;
  wire [RDQ_FLAG_W-1:0] bmul_spec_flags_e4;
  wire [2:0] bmul_chk_e6;

  wire dmul_valid_e4;
  wire [RDQ_WIN_W-1:0] dmul_sum_e4;
  wire [RDQ_WIN_W-1:0] dmul_carry_e4;
  wire dmul_cin_e4;
  wire dmul_sticky_e4;
  wire dmul_sign_e4;
  wire [RDQ_EXP_W-1:0] dmul_exp_e4;
  wire [RDQ_EXP_W-1:0] dmul_pref_e4;
  wire dmul_spec_e4;
  wire [2:0] dmul_spec_class_e4;
  wire dmul_spec_sign_e4;
  wire [RDQ_COEF_W-1:0] dmul_spec_pay_e4;
  wire [RDQ_FLAG_W-1:0] dmul_spec_flags_e4;

  wire [1:0] dmul_chk_e6;

  wire div_valid_e4;
  wire [RDQ_WIN_W-1:0] div_sum_e4;
  wire [RDQ_WIN_W-1:0] div_carry_e4;
  wire div_cin_e4;
  wire div_sticky_e4;
  wire div_sign_e4;
  wire [RDQ_EXP_W-1:0] div_exp_e4;
  wire [RDQ_EXP_W-1:0] div_pref_e4;
  wire div_spec_e4;
  wire [2:0] div_spec_class_e4;
  wire div_spec_sign_e4;
  wire [RDQ_COEF_W-1:0] div_spec_pay_e4;
  wire [RDQ_FLAG_W-1:0] div_spec_flags_e4;
  wire div_ec_valid;
  wire div_ec_ok;
  wire [1:0] div_chk_e6;

  // Issue reserves one engine result per E4 cycle, so the bundles are ORed,
  // each masked by its own valid.
  wire mul_valid_e4 = bmul_valid_e4 || dmul_valid_e4 || div_valid_e4;
  wire [RDQ_WIN_W-1:0] mul_sum_e4 = ({RDQ_WIN_W{bmul_valid_e4}} & bmul_sum_e4) |
      ({RDQ_WIN_W{dmul_valid_e4}} & dmul_sum_e4) | ({RDQ_WIN_W{div_valid_e4}} & div_sum_e4);
  wire [RDQ_WIN_W-1:0] mul_carry_e4 = ({RDQ_WIN_W{bmul_valid_e4}} & bmul_carry_e4) |
      ({RDQ_WIN_W{dmul_valid_e4}} & dmul_carry_e4) | ({RDQ_WIN_W{div_valid_e4}} & div_carry_e4);
  wire mul_cin_e4 = (bmul_valid_e4 && bmul_cin_e4) || (dmul_valid_e4 && dmul_cin_e4) ||
      (div_valid_e4 && div_cin_e4);
  wire mul_sticky_e4 = (bmul_valid_e4 && bmul_sticky_e4) || (dmul_valid_e4 && dmul_sticky_e4) ||
      (div_valid_e4 && div_sticky_e4);
  wire mul_sign_e4 = (bmul_valid_e4 && bmul_sign_e4) || (dmul_valid_e4 && dmul_sign_e4) ||
      (div_valid_e4 && div_sign_e4);
  wire [RDQ_EXP_W-1:0] mul_exp_e4 = ({RDQ_EXP_W{bmul_valid_e4}} & bmul_exp_e4) |
      ({RDQ_EXP_W{dmul_valid_e4}} & dmul_exp_e4) | ({RDQ_EXP_W{div_valid_e4}} & div_exp_e4);
  wire [RDQ_EXP_W-1:0] mul_pref_e4 = ({RDQ_EXP_W{bmul_valid_e4}} & bmul_pref_e4) |
      ({RDQ_EXP_W{dmul_valid_e4}} & dmul_pref_e4) | ({RDQ_EXP_W{div_valid_e4}} & div_pref_e4);
  wire mul_spec_e4 = (bmul_valid_e4 && bmul_spec_e4) || (dmul_valid_e4 && dmul_spec_e4) ||
      (div_valid_e4 && div_spec_e4);
  wire [2:0] mul_spec_class_e4 = ({3{bmul_valid_e4}} & bmul_spec_class_e4) |
      ({3{dmul_valid_e4}} & dmul_spec_class_e4) | ({3{div_valid_e4}} & div_spec_class_e4);
  wire mul_spec_sign_e4 = (bmul_valid_e4 && bmul_spec_sign_e4) ||
      (dmul_valid_e4 && dmul_spec_sign_e4) || (div_valid_e4 && div_spec_sign_e4);
  wire [RDQ_COEF_W-1:0] mul_spec_pay_e4 = ({RDQ_COEF_W{bmul_valid_e4}} & bmul_spec_pay_e4) |
      ({RDQ_COEF_W{dmul_valid_e4}} & dmul_spec_pay_e4) |
      ({RDQ_COEF_W{div_valid_e4}} & div_spec_pay_e4);
  wire [RDQ_FLAG_W-1:0] mul_spec_flags_e4 = ({RDQ_FLAG_W{bmul_valid_e4}} & bmul_spec_flags_e4) |
      ({RDQ_FLAG_W{dmul_valid_e4}} & dmul_spec_flags_e4) |
      ({RDQ_FLAG_W{div_valid_e4}} & div_spec_flags_e4);

  // Engine checks of the operation in E6, one engine per E4 slot
  assign eng_chk_e6[RDQ_CHK_ADD] = 1'b0;
  assign eng_chk_e6[RDQ_CHK_BCVT:RDQ_CHK_BMUL] = bmul_chk_e6;
  assign eng_chk_e6[RDQ_CHK_DFMA:RDQ_CHK_DMUL] = dmul_chk_e6;
  assign eng_chk_e6[RDQ_CHK_BDIV:RDQ_CHK_DDIV] = div_chk_e6;
  assign eng_chk_e6[RDQ_CHK_STORE] = 1'b0;

  // --------------------------------------------------------------------------
  // Issue and retirement
  // --------------------------------------------------------------------------
  rdq_iss u_iss (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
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
      .rf_raddr0           (rf_raddr0),
      .rf_raddr1           (rf_raddr1),
      .rf_raddr2           (rf_raddr2),
      .rf_rdata0           (rf_rdata0),
      .rf_rdata1           (rf_rdata1),
      .rf_rdata2           (rf_rdata2),
      .rf_rpar0            (rf_rpar0),
      .rf_rpar1            (rf_rpar1),
      .rf_rpar2            (rf_rpar2),
      .rf_wen0             (rf_wen0),
      .rf_waddr0           (rf_waddr0),
      .rf_wdata0           (rf_wdata0),
      .rf_wpar0            (rf_wpar0),
      .rf_wen1             (rf_wen1),
      .rf_waddr1           (rf_waddr1),
      .rf_wdata1           (rf_wdata1),
      .rf_wpar1            (rf_wpar1),
      .iss_valid_e1        (iss_valid_e1),
      .iss_valid_e2        (iss_valid_e2),
      .iss_valid_e3        (iss_valid_e3),
      .iss_valid_e4        (iss_valid_e4),
      .iss_valid_e5        (iss_valid_e5),
      .iss_valid_e6        (iss_valid_e6),
      .iss_valid_e7        (iss_valid_e7),
      .iss_valid_e8        (iss_valid_e8),
      .iss_opcode_e1       (iss_opcode_e1),
      .iss_opcode_e2       (iss_opcode_e2),
      .iss_opcode_e3       (iss_opcode_e3),
      .iss_opcode_e4       (iss_opcode_e4),
      .iss_opcode_e5       (iss_opcode_e5),
      .iss_opcode_e6       (iss_opcode_e6),
      .iss_opcode_e7       (iss_opcode_e7),
      .iss_opcode_e8       (iss_opcode_e8),
      .iss_format_e1       (iss_format_e1),
      .iss_format_e2       (iss_format_e2),
      .iss_format_e3       (iss_format_e3),
      .iss_format_e4       (iss_format_e4),
      .iss_format_e5       (iss_format_e5),
      .iss_format_e6       (iss_format_e6),
      .iss_format_e7       (iss_format_e7),
      .iss_format_e8       (iss_format_e8),
      .iss_rm_e1           (iss_rm_e1),
      .iss_rm_e2           (iss_rm_e2),
      .iss_rm_e3           (iss_rm_e3),
      .iss_rm_e4           (iss_rm_e4),
      .iss_rm_e5           (iss_rm_e5),
      .iss_rm_e6           (iss_rm_e6),
      .iss_rm_e7           (iss_rm_e7),
      .iss_rm_e8           (iss_rm_e8),
      .iss_src0_e1         (iss_src0_e1),
      .iss_src1_e1         (iss_src1_e1),
      .iss_src2_e1         (iss_src2_e1),
      .iss_host_e1         (iss_host_e1),
      .iss_host_e2         (iss_host_e2),
      .pak_data_e8         (pak_data_e8),
      .pak_flags_e8        (pak_flags_e8),
      .eng_chk_e6          (eng_chk_e6),
      .add_chk_e8          (add_chk_e8),
      .iss_flush           (iss_flush),
      .iss_div_cancel      (iss_div_cancel),
      .iss_trap_enables    (iss_trap_enables),
      .div_ec_valid        (div_ec_valid),
      .div_ec_ok           (div_ec_ok),
      .iss_ld_alloc        (iss_ld_alloc),
      .iss_ld_index        (iss_ld_index),
      .iss_ld_addr         (iss_ld_addr),
      .iss_ld_size         (iss_ld_size),
      .iss_st_alloc        (iss_st_alloc),
      .iss_st_addr         (iss_st_addr),
      .iss_st_size         (iss_st_size),
      .iss_st_commit       (iss_st_commit),
      .iss_st_data         (iss_st_data),
      .iss_st_par          (iss_st_par),
      .rf_lq_full          (rf_lq_full),
      .rf_sq_full          (rf_sq_full),
      .rf_st_accept        (rf_st_accept),
      .rf_st_error         (rf_st_error),
      .ldq_wb_valid        (ldq_wb_valid),
      .ldq_wb_index        (ldq_wb_index),
      .ldq_wb_data         (ldq_wb_data),
      .ldq_wb_error        (ldq_wb_error),
      .ldq_wb_par          (ldq_wb_par),
      .iss_obs_is_fire     (obs_is_fire),
      .iss_obs_is_tag      (obs_is_tag),
      .iss_obs_wb_fire     (obs_wb_fire),
      .iss_obs_wb_tag      (obs_wb_tag),
      .iss_obs_dwb_fire    (obs_dwb_fire),
      .iss_obs_dwb_tag     (obs_dwb_tag),
      .iss_obs_lwb_fire    (obs_lwb_fire),
      .iss_obs_lwb_tag     (obs_lwb_tag),
      .iss_obs_stall_struct(obs_stall_struct)
  );

  // --------------------------------------------------------------------------
  // Register file and memory queues
  // --------------------------------------------------------------------------
  rdq_rf u_rf (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .rf_raddr0    (rf_raddr0),
      .rf_raddr1    (rf_raddr1),
      .rf_raddr2    (rf_raddr2),
      .rf_rdata0    (rf_rdata0),
      .rf_rdata1    (rf_rdata1),
      .rf_rdata2    (rf_rdata2),
      .rf_rpar0     (rf_rpar0),
      .rf_rpar1     (rf_rpar1),
      .rf_rpar2     (rf_rpar2),
      .rf_wen0      (rf_wen0),
      .rf_waddr0    (rf_waddr0),
      .rf_wdata0    (rf_wdata0),
      .rf_wpar0     (rf_wpar0),
      .rf_wen1      (rf_wen1),
      .rf_waddr1    (rf_waddr1),
      .rf_wdata1    (rf_wdata1),
      .rf_wpar1     (rf_wpar1),
      .iss_ld_alloc (iss_ld_alloc),
      .iss_ld_index (iss_ld_index),
      .iss_ld_addr  (iss_ld_addr),
      .iss_ld_size  (iss_ld_size),
      .iss_st_alloc (iss_st_alloc),
      .iss_st_addr  (iss_st_addr),
      .iss_st_size  (iss_st_size),
      .iss_st_commit(iss_st_commit),
      .iss_st_data  (iss_st_data),
      .iss_st_par   (iss_st_par),
      .iss_flush    (iss_flush),
      .rf_lq_full   (rf_lq_full),
      .rf_sq_full   (rf_sq_full),
      .ldq_wb_valid (ldq_wb_valid),
      .ldq_wb_index (ldq_wb_index),
      .ldq_wb_data  (ldq_wb_data),
      .ldq_wb_par   (ldq_wb_par),
      .ldq_wb_error (ldq_wb_error),
      .rf_st_accept (rf_st_accept),
      .rf_st_error  (rf_st_error),
      .mreq_valid   (mreq_valid),
      .mreq_ready   (mreq_ready),
      .mreq_write   (mreq_write),
      .mreq_size    (mreq_size),
      .mreq_addr    (mreq_addr),
      .mreq_tag     (mreq_tag),
      .mreq_wdata   (mreq_wdata),
      .mrsp_valid   (mrsp_valid),
      .mrsp_tag     (mrsp_tag),
      .mrsp_data    (mrsp_data),
      .mrsp_error   (mrsp_error)
  );

  // --------------------------------------------------------------------------
  // E1 unpack
  // --------------------------------------------------------------------------
  wire unp0_sign_e2;
  wire [2:0] unp0_class_e2;
  wire [RDQ_COEF_W-1:0] unp0_coef_e2;
  wire [RDQ_EXP_W-1:0] unp0_exp_e2;
  wire [RDQ_LZC_W-1:0] unp0_lzc_e2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RDQ_BSIG_W-1:0] unp0_nsig_e2;
  wire [RDQ_EXP_W-1:0] unp0_nexp_e2;
  /* verilator lint_on UNUSEDSIGNAL */

  rdq_unp unp0 (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .format_e1(iss_format_e1),
      .data_e1  (iss_src0_e1),
      .sign_e2  (unp0_sign_e2),
      .class_e2 (unp0_class_e2),
      .coef_e2  (unp0_coef_e2),
      .exp_e2   (unp0_exp_e2),
      .lzc_e2   (unp0_lzc_e2),
      .nsig_e2  (unp0_nsig_e2),
      .nexp_e2  (unp0_nexp_e2)
  );

  wire unp1_sign_e2;
  wire [2:0] unp1_class_e2;
  wire [RDQ_COEF_W-1:0] unp1_coef_e2;
  wire [RDQ_EXP_W-1:0] unp1_exp_e2;
  wire [RDQ_LZC_W-1:0] unp1_lzc_e2;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RDQ_BSIG_W-1:0] unp1_nsig_e2;
  wire [RDQ_EXP_W-1:0] unp1_nexp_e2;
  /* verilator lint_on UNUSEDSIGNAL */

  rdq_unp unp1 (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .format_e1(iss_format_e1),
      .data_e1  (iss_src1_e1),
      .sign_e2  (unp1_sign_e2),
      .class_e2 (unp1_class_e2),
      .coef_e2  (unp1_coef_e2),
      .exp_e2   (unp1_exp_e2),
      .lzc_e2   (unp1_lzc_e2),
      .nsig_e2  (unp1_nsig_e2),
      .nexp_e2  (unp1_nexp_e2)
  );

  // Operand 2 and the normalized binary operands feed the multipliers and
  // the divide engine, which are not in the design yet.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unp2_sign_e2;
  wire [2:0] unp2_class_e2;
  wire [RDQ_COEF_W-1:0] unp2_coef_e2;
  wire [RDQ_EXP_W-1:0] unp2_exp_e2;
  wire [RDQ_LZC_W-1:0] unp2_lzc_e2;
  wire [RDQ_BSIG_W-1:0] unp2_nsig_e2;
  wire [RDQ_EXP_W-1:0] unp2_nexp_e2;
  /* verilator lint_on UNUSEDSIGNAL */

  rdq_unp unp2 (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .format_e1(iss_format_e1),
      .data_e1  (iss_src2_e1),
      .sign_e2  (unp2_sign_e2),
      .class_e2 (unp2_class_e2),
      .coef_e2  (unp2_coef_e2),
      .exp_e2   (unp2_exp_e2),
      .lzc_e2   (unp2_lzc_e2),
      .nsig_e2  (unp2_nsig_e2),
      .nexp_e2  (unp2_nexp_e2)
  );

  // --------------------------------------------------------------------------
  // E2, E3 swap and align
  // --------------------------------------------------------------------------
  wire [RDQ_WIN_W-1:0] aln_x_e4;
  wire [RDQ_WIN_W-1:0] aln_y_e4;
  wire aln_sticky_e4;
  wire aln_sub_e4;
  wire aln_sign_e4;
  wire [RDQ_EXP_W-1:0] aln_exp_e4;
  wire [RDQ_EXP_W-1:0] aln_pref_e4;
  wire [7:0] aln_rsh_e4;
  wire aln_spec_e4;
  wire [2:0] aln_spec_class_e4;
  wire aln_spec_sign_e4;
  wire [RDQ_COEF_W-1:0] aln_spec_pay_e4;
  wire [RDQ_FLAG_W-1:0] aln_spec_flags_e4;

  // --------------------------------------------------------------------------
  // Engines
  // --------------------------------------------------------------------------
  rdq_bmul u_bmul (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .iss_valid_e1      (iss_valid_e1),
      .iss_opcode_e1     (iss_opcode_e1),
      .iss_format_e1     (iss_format_e1),
      .iss_opcode_e2     (iss_opcode_e2),
      .iss_format_e2     (iss_format_e2),
      .iss_rm_e2         (iss_rm_e2),
      .iss_host_e2       (iss_host_e2),
      .unp0_sign_e2      (unp0_sign_e2),
      .unp0_class_e2     (unp0_class_e2),
      .unp0_coef_e2      (unp0_coef_e2),
      .unp0_exp_e2       (unp0_exp_e2),
      .unp0_lzc_e2       (unp0_lzc_e2),
      .unp0_nsig_e2      (unp0_nsig_e2),
      .unp0_nexp_e2      (unp0_nexp_e2),
      .unp1_sign_e2      (unp1_sign_e2),
      .unp1_class_e2     (unp1_class_e2),
      .unp1_coef_e2      (unp1_coef_e2),
      .unp1_exp_e2       (unp1_exp_e2),
      .unp1_lzc_e2       (unp1_lzc_e2),
      .unp1_nsig_e2      (unp1_nsig_e2),
      .unp1_nexp_e2      (unp1_nexp_e2),
      .unp2_sign_e2      (unp2_sign_e2),
      .unp2_class_e2     (unp2_class_e2),
      .unp2_coef_e2      (unp2_coef_e2),
      .unp2_exp_e2       (unp2_exp_e2),
      .unp2_lzc_e2       (unp2_lzc_e2),
      .unp2_nsig_e2      (unp2_nsig_e2),
      .unp2_nexp_e2      (unp2_nexp_e2),
      .iss_flush         (iss_flush),
      .bmul_valid_e4     (bmul_valid_e4),
      .bmul_sum_e4       (bmul_sum_e4),
      .bmul_carry_e4     (bmul_carry_e4),
      .bmul_cin_e4       (bmul_cin_e4),
      .bmul_sticky_e4    (bmul_sticky_e4),
      .bmul_sign_e4      (bmul_sign_e4),
      .bmul_exp_e4       (bmul_exp_e4),
      .bmul_pref_e4      (bmul_pref_e4),
      .bmul_spec_e4      (bmul_spec_e4),
      .bmul_spec_class_e4(bmul_spec_class_e4),
      .bmul_spec_sign_e4 (bmul_spec_sign_e4),
      .bmul_spec_pay_e4  (bmul_spec_pay_e4),
      .bmul_spec_flags_e4(bmul_spec_flags_e4),
      .bmul_chk_e6       (bmul_chk_e6)
  );

  rdq_dmul u_dmul (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .iss_valid_e2      (iss_valid_e2),
      .iss_opcode_e2     (iss_opcode_e2),
      .iss_format_e2     (iss_format_e2),
      .iss_rm_e2         (iss_rm_e2),
      .iss_host_e2       (iss_host_e2),
      .unp0_sign_e2      (unp0_sign_e2),
      .unp0_class_e2     (unp0_class_e2),
      .unp0_coef_e2      (unp0_coef_e2),
      .unp0_exp_e2       (unp0_exp_e2),
      .unp0_lzc_e2       (unp0_lzc_e2),
      .unp0_nsig_e2      (unp0_nsig_e2),
      .unp0_nexp_e2      (unp0_nexp_e2),
      .unp1_sign_e2      (unp1_sign_e2),
      .unp1_class_e2     (unp1_class_e2),
      .unp1_coef_e2      (unp1_coef_e2),
      .unp1_exp_e2       (unp1_exp_e2),
      .unp1_lzc_e2       (unp1_lzc_e2),
      .unp1_nsig_e2      (unp1_nsig_e2),
      .unp1_nexp_e2      (unp1_nexp_e2),
      .unp2_sign_e2      (unp2_sign_e2),
      .unp2_class_e2     (unp2_class_e2),
      .unp2_coef_e2      (unp2_coef_e2),
      .unp2_exp_e2       (unp2_exp_e2),
      .unp2_lzc_e2       (unp2_lzc_e2),
      .unp2_nsig_e2      (unp2_nsig_e2),
      .unp2_nexp_e2      (unp2_nexp_e2),
      .iss_flush         (iss_flush),
      .dmul_valid_e4     (dmul_valid_e4),
      .dmul_sum_e4       (dmul_sum_e4),
      .dmul_carry_e4     (dmul_carry_e4),
      .dmul_cin_e4       (dmul_cin_e4),
      .dmul_sticky_e4    (dmul_sticky_e4),
      .dmul_sign_e4      (dmul_sign_e4),
      .dmul_exp_e4       (dmul_exp_e4),
      .dmul_pref_e4      (dmul_pref_e4),
      .dmul_spec_e4      (dmul_spec_e4),
      .dmul_spec_class_e4(dmul_spec_class_e4),
      .dmul_spec_sign_e4 (dmul_spec_sign_e4),
      .dmul_spec_pay_e4  (dmul_spec_pay_e4),
      .dmul_spec_flags_e4(dmul_spec_flags_e4),
      .dmul_chk_e6       (dmul_chk_e6)
  );

  rdq_div u_div (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .iss_valid_e2     (iss_valid_e2),
      .iss_opcode_e2    (iss_opcode_e2),
      .iss_format_e2    (iss_format_e2),
      .iss_rm_e2        (iss_rm_e2),
      .iss_host_e2      (iss_host_e2),
      .unp0_sign_e2     (unp0_sign_e2),
      .unp0_class_e2    (unp0_class_e2),
      .unp0_coef_e2     (unp0_coef_e2),
      .unp0_exp_e2      (unp0_exp_e2),
      .unp0_lzc_e2      (unp0_lzc_e2),
      .unp0_nsig_e2     (unp0_nsig_e2),
      .unp0_nexp_e2     (unp0_nexp_e2),
      .unp1_sign_e2     (unp1_sign_e2),
      .unp1_class_e2    (unp1_class_e2),
      .unp1_coef_e2     (unp1_coef_e2),
      .unp1_exp_e2      (unp1_exp_e2),
      .unp1_lzc_e2      (unp1_lzc_e2),
      .unp1_nsig_e2     (unp1_nsig_e2),
      .unp1_nexp_e2     (unp1_nexp_e2),
      .cr_enables       (iss_trap_enables),
      .iss_div_cancel   (iss_div_cancel),
      .div_ec_valid     (div_ec_valid),
      .div_ec_ok        (div_ec_ok),
      .div_valid_e4     (div_valid_e4),
      .div_sum_e4       (div_sum_e4),
      .div_carry_e4     (div_carry_e4),
      .div_cin_e4       (div_cin_e4),
      .div_sticky_e4    (div_sticky_e4),
      .div_sign_e4      (div_sign_e4),
      .div_exp_e4       (div_exp_e4),
      .div_pref_e4      (div_pref_e4),
      .div_spec_e4      (div_spec_e4),
      .div_spec_class_e4(div_spec_class_e4),
      .div_spec_sign_e4 (div_spec_sign_e4),
      .div_spec_pay_e4  (div_spec_pay_e4),
      .div_spec_flags_e4(div_spec_flags_e4),
      .div_chk_e6       (div_chk_e6)
  );

  rdq_aln u_aln (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .iss_valid_e2     (iss_valid_e2),
      .iss_opcode_e2    (iss_opcode_e2),
      .iss_format_e2    (iss_format_e2),
      .iss_host_e2      (iss_host_e2),
      .iss_valid_e3     (iss_valid_e3),
      .op0_sign_e2      (unp0_sign_e2),
      .op0_class_e2     (unp0_class_e2),
      .op0_coef_e2      (unp0_coef_e2),
      .op0_exp_e2       (unp0_exp_e2),
      .op0_lzc_e2       (unp0_lzc_e2),
      .op1_sign_e2      (unp1_sign_e2),
      .op1_class_e2     (unp1_class_e2),
      .op1_coef_e2      (unp1_coef_e2),
      .op1_exp_e2       (unp1_exp_e2),
      .op1_lzc_e2       (unp1_lzc_e2),
      .aln_x_e4         (aln_x_e4),
      .aln_y_e4         (aln_y_e4),
      .aln_sticky_e4    (aln_sticky_e4),
      .aln_sub_e4       (aln_sub_e4),
      .aln_sign_e4      (aln_sign_e4),
      .aln_exp_e4       (aln_exp_e4),
      .aln_pref_e4      (aln_pref_e4),
      .aln_rsh_e4       (aln_rsh_e4),
      .aln_spec_e4      (aln_spec_e4),
      .aln_spec_class_e4(aln_spec_class_e4),
      .aln_spec_sign_e4 (aln_spec_sign_e4),
      .aln_spec_pay_e4  (aln_spec_pay_e4),
      .aln_spec_flags_e4(aln_spec_flags_e4)
  );

  // --------------------------------------------------------------------------
  // E4, E5 compound adder
  // --------------------------------------------------------------------------
  wire [RDQ_WIN_W-1:0] add_h0_e6;
  wire [RDQ_WIN_W-1:0] add_h1_e6;
  wire [RDQ_WIN_W-1:0] add_hc_e6;
  wire add_cout_e6;
  wire add_cout1_e6;
  wire add_cin_e6;
  wire [1:0] add_mode_e6;
  wire add_cextra_e6;
  wire add_sub_e6;
  wire add_near_e6;
  wire [7:0] add_rpos_e6;
  wire add_lmin_e6;
  wire [7:0] add_nsh_e6;
  wire [7:0] add_ncnt_e6;
  wire add_nlim_e6;
  wire add_sticky_e6;
  wire add_sign_e6;
  wire [RDQ_EXP_W-1:0] add_exp_e6;
  wire [RDQ_EXP_W-1:0] add_pref_e6;
  wire add_spec_e6;
  wire [2:0] add_spec_class_e6;
  wire add_spec_sign_e6;
  wire [RDQ_COEF_W-1:0] add_spec_pay_e6;
  wire [RDQ_FLAG_W-1:0] add_spec_flags_e6;

  rdq_add u_add (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .iss_valid_e4     (iss_valid_e4),
      .iss_opcode_e4    (iss_opcode_e4),
      .iss_format_e4    (iss_format_e4),
      .iss_rm_e4        (iss_rm_e4),
      .aln_x_e4         (aln_x_e4),
      .aln_y_e4         (aln_y_e4),
      .aln_sticky_e4    (aln_sticky_e4),
      .aln_sub_e4       (aln_sub_e4),
      .aln_sign_e4      (aln_sign_e4),
      .aln_exp_e4       (aln_exp_e4),
      .aln_pref_e4      (aln_pref_e4),
      .aln_rsh_e4       (aln_rsh_e4),
      .aln_spec_e4      (aln_spec_e4),
      .aln_spec_class_e4(aln_spec_class_e4),
      .aln_spec_sign_e4 (aln_spec_sign_e4),
      .aln_spec_pay_e4  (aln_spec_pay_e4),
      .aln_spec_flags_e4(aln_spec_flags_e4),
      .mul_valid_e4     (mul_valid_e4),
      .mul_sum_e4       (mul_sum_e4),
      .mul_carry_e4     (mul_carry_e4),
      .mul_cin_e4       (mul_cin_e4),
      .mul_sticky_e4    (mul_sticky_e4),
      .mul_sign_e4      (mul_sign_e4),
      .mul_exp_e4       (mul_exp_e4),
      .mul_pref_e4      (mul_pref_e4),
      .mul_spec_e4      (mul_spec_e4),
      .mul_spec_class_e4(mul_spec_class_e4),
      .mul_spec_sign_e4 (mul_spec_sign_e4),
      .mul_spec_pay_e4  (mul_spec_pay_e4),
      .mul_spec_flags_e4(mul_spec_flags_e4),
      .add_h0_e6        (add_h0_e6),
      .add_h1_e6        (add_h1_e6),
      .add_hc_e6        (add_hc_e6),
      .add_cout_e6      (add_cout_e6),
      .add_cout1_e6     (add_cout1_e6),
      .add_cin_e6       (add_cin_e6),
      .add_mode_e6      (add_mode_e6),
      .add_cextra_e6    (add_cextra_e6),
      .add_sub_e6       (add_sub_e6),
      .add_near_e6      (add_near_e6),
      .add_rpos_e6      (add_rpos_e6),
      .add_lmin_e6      (add_lmin_e6),
      .add_nsh_e6       (add_nsh_e6),
      .add_ncnt_e6      (add_ncnt_e6),
      .add_nlim_e6      (add_nlim_e6),
      .add_sticky_e6    (add_sticky_e6),
      .add_sign_e6      (add_sign_e6),
      .add_exp_e6       (add_exp_e6),
      .add_pref_e6      (add_pref_e6),
      .add_spec_e6      (add_spec_e6),
      .add_spec_class_e6(add_spec_class_e6),
      .add_spec_sign_e6 (add_spec_sign_e6),
      .add_spec_pay_e6  (add_spec_pay_e6),
      .add_spec_flags_e6(add_spec_flags_e6),
      .add_chk_e8       (add_chk_e8)
  );

  // --------------------------------------------------------------------------
  // E6, E7 round
  // --------------------------------------------------------------------------
  wire rnd_sign_e8;
  wire [2:0] rnd_class_e8;
  wire [RDQ_COEF_W-1:0] rnd_coef_e8;
  wire [RDQ_EXP_W-1:0] rnd_exp_e8;
  wire [RDQ_FLAG_W-1:0] rnd_flags_e8;

  rdq_rnd u_rnd (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .iss_opcode_e6    (iss_opcode_e6),
      .iss_format_e6    (iss_format_e6),
      .iss_rm_e6        (iss_rm_e6),
      .iss_opcode_e7    (iss_opcode_e7),
      .iss_format_e7    (iss_format_e7),
      .iss_rm_e7        (iss_rm_e7),
      .add_h0_e6        (add_h0_e6),
      .add_h1_e6        (add_h1_e6),
      .add_hc_e6        (add_hc_e6),
      .add_cout_e6      (add_cout_e6),
      .add_cout1_e6     (add_cout1_e6),
      .add_cin_e6       (add_cin_e6),
      .add_mode_e6      (add_mode_e6),
      .add_cextra_e6    (add_cextra_e6),
      .add_sub_e6       (add_sub_e6),
      .add_near_e6      (add_near_e6),
      .add_rpos_e6      (add_rpos_e6),
      .add_lmin_e6      (add_lmin_e6),
      .add_nsh_e6       (add_nsh_e6),
      .add_ncnt_e6      (add_ncnt_e6),
      .add_nlim_e6      (add_nlim_e6),
      .add_sticky_e6    (add_sticky_e6),
      .add_sign_e6      (add_sign_e6),
      .add_exp_e6       (add_exp_e6),
      .add_pref_e6      (add_pref_e6),
      .add_spec_e6      (add_spec_e6),
      .add_spec_class_e6(add_spec_class_e6),
      .add_spec_sign_e6 (add_spec_sign_e6),
      .add_spec_pay_e6  (add_spec_pay_e6),
      .add_spec_flags_e6(add_spec_flags_e6),
      .rnd_sign_e8      (rnd_sign_e8),
      .rnd_class_e8     (rnd_class_e8),
      .rnd_coef_e8      (rnd_coef_e8),
      .rnd_exp_e8       (rnd_exp_e8),
      .rnd_flags_e8     (rnd_flags_e8)
  );


  // --------------------------------------------------------------------------
  // E8 pack
  // --------------------------------------------------------------------------
  rdq_pak u_pak (
      .rnd_sign_e8  (rnd_sign_e8),
      .rnd_class_e8 (rnd_class_e8),
      .rnd_coef_e8  (rnd_coef_e8),
      .rnd_exp_e8   (rnd_exp_e8),
      .rnd_flags_e8 (rnd_flags_e8),
      .iss_format_e8(iss_format_e8),
      .iss_opcode_e8(iss_opcode_e8),
      .pak_data_e8  (pak_data_e8),
      .pak_flags_e8 (pak_flags_e8)
  );

endmodule
