// ============================================================================
// rdq_iss_is.v : operand select and issue decision
// ============================================================================

module rdq_iss_is (
    clk,
    rst_n,
    iq_valid,
    iq_opcode,
    iq_format,
    iq_src0,
    iq_dst,
    iq_host,
    iq_host_par,
    dec_use_src0,
    dec_use_src1,
    dec_use_src2,
    dec_dst_as_src0,
    dec_wrcr,
    dec_load,
    dec_store,
    dec_msize,
    dec_bmul,
    dec_dmul,
    dec_div,
    dec_engine,
    iss_reg0_is,
    rf_rdata0,
    rf_rdata1,
    rf_rdata2,
    rf_rpar0,
    rf_rpar1,
    rf_rpar2,
    sb_pending0,
    sb_pending1,
    sb_pending2,
    sb_producer0,
    sb_producer1,
    sb_producer2,
    sb_div0,
    sb_div1,
    sb_div2,
    cb_read_done0,
    cb_read_done1,
    cb_read_done2,
    cb_read_data0,
    cb_read_data1,
    cb_read_data2,
    cb_read_par0,
    cb_read_par1,
    cb_read_par2,
    cb_pipe_wb,
    ctl_index_e8,
    iss_data_e8,
    iss_par_e8,
    iss_div_early_e8,
    ldq_wb_valid,
    ldq_wb_index,
    ldq_wb_data,
    ldq_wb_par,
    cb_tail,
    cb_full,
    cb_empty,
    slot_pipe_busy,
    slot_engine_busy,
    slot_bmul_busy,
    slot_dmul_busy,
    slot_div_busy,
    rf_lq_full,
    rf_sq_full,
    iss_trap_pending_q,
    iss_trap_take_cm,
    iss_commit_cm,
    cb_head_wrcr,
    iss_fire_is,
    iss_stall_struct_is,
    iss_ld_alloc,
    iss_ld_index,
    iss_ld_addr,
    iss_ld_size,
    iss_st_alloc,
    iss_st_addr,
    iss_st_size,
    iss_src0_e1,
    iss_src1_e1,
    iss_src2_e1,
    iss_host_e1,
    iss_par0_e1,
    iss_host_par_e1,
    iss_check_is,
    iss_psrc_e2
);

  `include "rdq_defs.vh"

  input wire clk;
  input wire rst_n;

  // Operation in IS
  input wire iq_valid;
  input wire [RDQ_OPC_W-1:0] iq_opcode;
  input wire [RDQ_FMT_W-1:0] iq_format;
  input wire [RDQ_REG_W-1:0] iq_src0;
  input wire [RDQ_REG_W-1:0] iq_dst;
  input wire [RDQ_HOST_W-1:0] iq_host;
  input wire [1:0] iq_host_par;
  input wire dec_use_src0;
  input wire dec_use_src1;
  input wire dec_use_src2;
  input wire dec_dst_as_src0;
  input wire dec_wrcr;
  input wire dec_load;
  input wire dec_store;
  input wire [RDQ_MSIZE_W-1:0] dec_msize;
  input wire dec_bmul;
  input wire dec_dmul;
  input wire dec_div;
  input wire dec_engine;
  output wire [RDQ_REG_W-1:0] iss_reg0_is;

  // Sources
  input wire [RDQ_DATA_W-1:0] rf_rdata0;
  input wire [RDQ_DATA_W-1:0] rf_rdata1;
  input wire [RDQ_DATA_W-1:0] rf_rdata2;
  input wire [RDQ_PAR_W-1:0] rf_rpar0;
  input wire [RDQ_PAR_W-1:0] rf_rpar1;
  input wire [RDQ_PAR_W-1:0] rf_rpar2;
  input wire sb_pending0;
  input wire sb_pending1;
  input wire sb_pending2;
  input wire [RDQ_CB_IDX_W-1:0] sb_producer0;
  input wire [RDQ_CB_IDX_W-1:0] sb_producer1;
  input wire [RDQ_CB_IDX_W-1:0] sb_producer2;
  input wire sb_div0;
  input wire sb_div1;
  input wire sb_div2;
  input wire cb_read_done0;
  input wire cb_read_done1;
  input wire cb_read_done2;
  input wire [RDQ_DATA_W-1:0] cb_read_data0;
  input wire [RDQ_DATA_W-1:0] cb_read_data1;
  input wire [RDQ_DATA_W-1:0] cb_read_data2;
  input wire [RDQ_PAR_W-1:0] cb_read_par0;
  input wire [RDQ_PAR_W-1:0] cb_read_par1;
  input wire [RDQ_PAR_W-1:0] cb_read_par2;

  // Results forwarded in this cycle
  input wire cb_pipe_wb;
  input wire [RDQ_CB_IDX_W-1:0] ctl_index_e8;
  input wire [RDQ_DATA_W-1:0] iss_data_e8;
  input wire [RDQ_PAR_W-1:0] iss_par_e8;
  input wire iss_div_early_e8;
  input wire ldq_wb_valid;
  input wire [RDQ_CB_IDX_W-1:0] ldq_wb_index;
  input wire [RDQ_DATA_W-1:0] ldq_wb_data;
  input wire [RDQ_PAR_W-1:0] ldq_wb_par;

  // Structural state
  input wire [RDQ_CB_IDX_W-1:0] cb_tail;
  input wire cb_full;
  input wire cb_empty;
  input wire slot_pipe_busy;
  input wire slot_engine_busy;
  input wire slot_bmul_busy;
  input wire slot_dmul_busy;
  input wire slot_div_busy;
  input wire rf_lq_full;
  input wire rf_sq_full;

  // Commit and traps
  input wire iss_trap_pending_q;
  input wire iss_trap_take_cm;
  input wire iss_commit_cm;
  input wire cb_head_wrcr;

  // Issue
  output wire iss_fire_is;
  output wire iss_stall_struct_is;
  output wire iss_ld_alloc;
  output wire [RDQ_CB_IDX_W-1:0] iss_ld_index;
  output wire [RDQ_ADDR_W-1:0] iss_ld_addr;
  output wire [RDQ_MSIZE_W-1:0] iss_ld_size;
  output wire iss_st_alloc;
  output wire [RDQ_ADDR_W-1:0] iss_st_addr;
  output wire [RDQ_MSIZE_W-1:0] iss_st_size;

  // E1 input flops
  output reg [RDQ_DATA_W-1:0] iss_src0_e1;
  output reg [RDQ_DATA_W-1:0] iss_src1_e1;
  output reg [RDQ_DATA_W-1:0] iss_src2_e1;
  output reg [RDQ_HOST_W-1:0] iss_host_e1;
  output reg [RDQ_PAR_W-1:0] iss_par0_e1;
  output reg [1:0] iss_host_par_e1;

  // Operand parity check
  output wire iss_check_is;
  output wire [RDQ_PSRC_S2:RDQ_PSRC_S0] iss_psrc_e2;

  // --------------------------------------------------------------------------
  // Operand select
  // --------------------------------------------------------------------------
  assign iss_reg0_is = dec_dst_as_src0 ? iq_dst : iq_src0;
  wire iss_use0_is = dec_use_src0 || dec_dst_as_src0;

  // Producer hits, one per result source
  wire iss_pipe_hit0_is = cb_pipe_wb && !sb_div0 && (ctl_index_e8 == sb_producer0);
  wire iss_pipe_hit1_is = cb_pipe_wb && !sb_div1 && (ctl_index_e8 == sb_producer1);
  wire iss_pipe_hit2_is = cb_pipe_wb && !sb_div2 && (ctl_index_e8 == sb_producer2);
  wire iss_div_hit0_is = iss_div_early_e8 && sb_div0;
  wire iss_div_hit1_is = iss_div_early_e8 && sb_div1;
  wire iss_div_hit2_is = iss_div_early_e8 && sb_div2;
  wire iss_ldq_wait0_is = ldq_wb_valid && !sb_div0;
  wire iss_ldq_wait1_is = ldq_wb_valid && !sb_div1;
  wire iss_ldq_wait2_is = ldq_wb_valid && !sb_div2;
  wire iss_done0_is = cb_read_done0 && !sb_div0;
  wire iss_done1_is = cb_read_done1 && !sb_div1;
  wire iss_done2_is = cb_read_done2 && !sb_div2;

  // Ready without the load return
  wire iss_early0_is = !iss_use0_is || !sb_pending0 || iss_done0_is || iss_pipe_hit0_is ||
      iss_div_hit0_is;
  wire iss_early1_is = !dec_use_src1 || !sb_pending1 || iss_done1_is || iss_pipe_hit1_is ||
      iss_div_hit1_is;
  wire iss_early2_is = !dec_use_src2 || !sb_pending2 || iss_done2_is || iss_pipe_hit2_is ||
      iss_div_hit2_is;

  // The registered load index reaches IS late. It selects one of the
  // readiness results formed for each of its values, so that it passes no
  // producer compare on its way to the issue decision.
  wire [RDQ_CB_DEPTH-1:0] iss_ready_by_load_is;

  genvar load_index;
  generate
    for (load_index = 0; load_index < RDQ_CB_DEPTH; load_index = load_index + 1) begin : gen_load
      wire [RDQ_CB_IDX_W-1:0] index = load_index;

      assign iss_ready_by_load_is[load_index] =
          (iss_early0_is || (iss_ldq_wait0_is && (sb_producer0 == index))) &&
          (iss_early1_is || (iss_ldq_wait1_is && (sb_producer1 == index))) &&
          (iss_early2_is || (iss_ldq_wait2_is && (sb_producer2 == index)));
    end
  endgenerate

  reg [RDQ_DATA_W-1:0] iss_data0_is;
  reg [RDQ_DATA_W-1:0] iss_data1_is;
  reg [RDQ_DATA_W-1:0] iss_data2_is;
  reg [ RDQ_PAR_W-1:0] iss_par0_is;
  reg [ RDQ_PAR_W-1:0] iss_par1_is;
  reg [ RDQ_PAR_W-1:0] iss_par2_is;

  always @(*) begin
    if (!sb_pending0) begin
      iss_data0_is = rf_rdata0;
      iss_par0_is  = rf_rpar0;
    end else if (iss_done0_is) begin
      iss_data0_is = cb_read_data0;
      iss_par0_is  = cb_read_par0;
    end else if (iss_pipe_hit0_is || iss_div_hit0_is) begin
      iss_data0_is = iss_data_e8;
      iss_par0_is  = iss_par_e8;
    end else begin
      iss_data0_is = ldq_wb_data;
      iss_par0_is  = ldq_wb_par;
    end
  end

  always @(*) begin
    if (!sb_pending1) begin
      iss_data1_is = rf_rdata1;
      iss_par1_is  = rf_rpar1;
    end else if (iss_done1_is) begin
      iss_data1_is = cb_read_data1;
      iss_par1_is  = cb_read_par1;
    end else if (iss_pipe_hit1_is || iss_div_hit1_is) begin
      iss_data1_is = iss_data_e8;
      iss_par1_is  = iss_par_e8;
    end else begin
      iss_data1_is = ldq_wb_data;
      iss_par1_is  = ldq_wb_par;
    end
  end

  always @(*) begin
    if (!sb_pending2) begin
      iss_data2_is = rf_rdata2;
      iss_par2_is  = rf_rpar2;
    end else if (iss_done2_is) begin
      iss_data2_is = cb_read_data2;
      iss_par2_is  = cb_read_par2;
    end else if (iss_pipe_hit2_is || iss_div_hit2_is) begin
      iss_data2_is = iss_data_e8;
      iss_par2_is  = iss_par_e8;
    end else begin
      iss_data2_is = ldq_wb_data;
      iss_par2_is  = ldq_wb_par;
    end
  end

  // --------------------------------------------------------------------------
  // Words checked in E1
  // --------------------------------------------------------------------------
  // The format field names the source format, also for the conversions. The
  // half moves keep one half of their destination, read as source 0, and
  // the host operands are not register values.
  localparam [RDQ_PAR_W-1:0] ISS_WORDS_LOW = 4'b0011;
  localparam [RDQ_PAR_W-1:0] ISS_WORDS_HIGH = 4'b1100;

  reg [RDQ_PAR_W-1:0] iss_format_words_is;
  reg [RDQ_PAR_W-1:0] iss_words0_is;

  always @(*) begin
    case (iq_format)
      RDQ_FMT_D32: iss_format_words_is = 4'b0001;
      RDQ_FMT_D64, RDQ_FMT_B64: iss_format_words_is = ISS_WORDS_LOW;
      default: iss_format_words_is = 4'b1111;
    endcase
  end

  always @(*) begin
    if (!iss_use0_is) begin
      iss_words0_is = {RDQ_PAR_W{1'b0}};
    end else begin
      case (iq_opcode)
        RDQ_OP_MVHL, RDQ_OP_MVRH: iss_words0_is = ISS_WORDS_HIGH;
        RDQ_OP_MVHH, RDQ_OP_MVRL: iss_words0_is = ISS_WORDS_LOW;
        default: iss_words0_is = iss_format_words_is;
      endcase
    end
  end

  wire [RDQ_PAR_W-1:0] iss_words1_is = iss_format_words_is & {RDQ_PAR_W{dec_use_src1}};
  wire [RDQ_PAR_W-1:0] iss_words2_is = iss_format_words_is & {RDQ_PAR_W{dec_use_src2}};

  assign iss_check_is = dec_use_src0 || dec_use_src1 || dec_use_src2 || dec_dst_as_src0;

  // --------------------------------------------------------------------------
  // Issue decision
  // --------------------------------------------------------------------------
  reg iss_wrcr_busy_q;

  wire iss_head_is = iq_valid && !iss_trap_pending_q;
  wire iss_sources_ready_is = iss_ready_by_load_is[ldq_wb_index];
  wire iss_slot_conflict_is = dec_engine ? slot_engine_busy : (slot_pipe_busy && !dec_load);
  wire iss_unit_busy_is = (dec_bmul && slot_bmul_busy) || (dec_dmul && slot_dmul_busy) ||
      (dec_div && slot_div_busy);
  wire iss_queue_full_is = (dec_load && rf_lq_full) || (dec_store && rf_sq_full);
  wire iss_struct_is = cb_full || iss_slot_conflict_is || iss_unit_busy_is || iss_queue_full_is;
  wire iss_serial_block_is = iss_wrcr_busy_q || (dec_wrcr && (!cb_empty || slot_div_busy));

  assign iss_fire_is = iss_head_is && iss_sources_ready_is && !iss_struct_is &&
      !iss_serial_block_is && !iss_trap_take_cm;

  // Structural stall with the sources available, WRCR serialization included
  assign iss_stall_struct_is = iss_head_is && iss_sources_ready_is &&
      (iss_struct_is || iss_serial_block_is);

  // Memory queues
  assign iss_ld_alloc = iss_fire_is && dec_load;
  assign iss_ld_index = cb_tail;
  assign iss_ld_addr = iq_host;
  assign iss_ld_size = dec_msize;
  assign iss_st_alloc = iss_fire_is && dec_store;
  assign iss_st_addr = iq_host;
  assign iss_st_size = dec_msize;

  // E1 input flops
  reg [RDQ_PAR_W-1:0] iss_par1_e1;
  reg [RDQ_PAR_W-1:0] iss_par2_e1;
  reg [RDQ_PAR_W-1:0] iss_words0_e1;
  reg [RDQ_PAR_W-1:0] iss_words1_e1;
  reg [RDQ_PAR_W-1:0] iss_words2_e1;

  always @(posedge clk) begin
    if (iss_fire_is) begin
      iss_src0_e1     <= iss_data0_is;
      iss_src1_e1     <= iss_data1_is;
      iss_src2_e1     <= iss_data2_is;
      iss_host_e1     <= iq_host;
      iss_host_par_e1 <= iq_host_par;
      iss_par0_e1     <= iss_par0_is;
      iss_par1_e1     <= iss_par1_is;
      iss_par2_e1     <= iss_par2_is;
      iss_words0_e1   <= iss_words0_is;
      iss_words1_e1   <= iss_words1_is;
      iss_words2_e1   <= iss_words2_is;
    end
  end

  // --------------------------------------------------------------------------
  // E1 operand check
  // --------------------------------------------------------------------------
  function automatic [RDQ_PAR_W-1:0] iss_parity(input [RDQ_DATA_W-1:0] value);
    integer word;
    begin
      for (word = 0; word < RDQ_PAR_W; word = word + 1) begin
        iss_parity[word] = ^value[word*RDQ_WORD_W+:RDQ_WORD_W];
      end
    end
  endfunction

  wire iss_fail0_e1 = |((iss_parity(iss_src0_e1) ^ iss_par0_e1) & iss_words0_e1);
  wire iss_fail1_e1 = |((iss_parity(iss_src1_e1) ^ iss_par1_e1) & iss_words1_e1);
  wire iss_fail2_e1 = |((iss_parity(iss_src2_e1) ^ iss_par2_e1) & iss_words2_e1);

  // The result is written into the entry in E2, gated by the E2 valid.
  reg [RDQ_PSRC_S2:RDQ_PSRC_S0] iss_psrc_q;

  always @(posedge clk) begin
    iss_psrc_q <= {iss_fail2_e1, iss_fail1_e1, iss_fail0_e1};
  end

  assign iss_psrc_e2 = iss_psrc_q;

  // A control register write holds every younger operation until it commits.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_wrcr_busy_q <= 1'b0;
    end else if (iss_trap_take_cm) begin
      iss_wrcr_busy_q <= 1'b0;
    end else if (iss_fire_is && dec_wrcr) begin
      iss_wrcr_busy_q <= 1'b1;
    end else if (iss_commit_cm && cb_head_wrcr) begin
      iss_wrcr_busy_q <= 1'b0;
    end
  end

endmodule
