// ============================================================================
// rdq_iss_cb.v : completion buffer, 16 entries in program order
// ============================================================================

module rdq_iss_cb (
    clk,
    rst_n,
    cb_flush,
    cb_alloc,
    cb_alloc_tag,
    cb_alloc_dst,
    cb_alloc_write_reg,
    cb_alloc_host_result,
    cb_alloc_ill,
    cb_alloc_rdcr,
    cb_alloc_wrcr,
    cb_alloc_div,
    cb_alloc_store,
    cb_alloc_checked,
    cb_tail,
    cb_full,
    cb_empty,
    cb_pipe_wb,
    cb_pipe_index,
    cb_pipe_data,
    cb_pipe_flags,
    cb_pipe_par,
    cb_pipe_chk,
    cb_pipe_tag,
    cb_early_mark,
    cb_early_index,
    cb_div_arriving,
    ldq_wb_valid,
    ldq_wb_index,
    ldq_wb_data,
    ldq_wb_error,
    ldq_wb_par,
    cb_load_tag,
    cb_e1_write,
    cb_e1_index,
    cb_e1_psrc,
    cb_read_index0,
    cb_read_index1,
    cb_read_index2,
    cb_read_done0,
    cb_read_done1,
    cb_read_done2,
    cb_read_data0,
    cb_read_data1,
    cb_read_data2,
    cb_read_par0,
    cb_read_par1,
    cb_read_par2,
    cb_commit,
    cb_trap_enables,
    cb_rdcr_hold,
    cb_head_onehot,
    cb_head_ready,
    cb_head_trap,
    cb_head_ready_trap,
    cb_head_ready_write,
    cb_head_tag,
    cb_head_dst,
    cb_head_host_result,
    cb_head_ill,
    cb_head_load_error,
    cb_head_rdcr,
    cb_head_wrcr,
    cb_head_store,
    cb_head_early,
    cb_head_data,
    cb_head_flags,
    cb_head_par,
    cb_head_error,
    cb_head_psrc,
    cb_head_chk
);

  `include "rdq_defs.vh"

  localparam integer CB_CNT_W = RDQ_CB_IDX_W + 1;

  input wire clk;
  input wire rst_n;
  input wire cb_flush;

  // Allocation at issue
  input wire cb_alloc;
  input wire [RDQ_TAG_W-1:0] cb_alloc_tag;
  input wire [RDQ_REG_W-1:0] cb_alloc_dst;
  input wire cb_alloc_write_reg;
  input wire cb_alloc_host_result;
  input wire cb_alloc_ill;
  input wire cb_alloc_rdcr;
  input wire cb_alloc_wrcr;
  input wire cb_alloc_div;
  input wire cb_alloc_store;
  input wire cb_alloc_checked;
  output wire [RDQ_CB_IDX_W-1:0] cb_tail;
  output wire cb_full;
  output wire cb_empty;

  // Pipeline write at E8
  input wire cb_pipe_wb;
  input wire [RDQ_CB_IDX_W-1:0] cb_pipe_index;
  input wire [RDQ_DATA_W-1:0] cb_pipe_data;
  input wire [RDQ_FLAG_W-1:0] cb_pipe_flags;
  input wire [RDQ_PAR_W-1:0] cb_pipe_par;
  input wire [RDQ_CHK_W-1:0] cb_pipe_chk;
  output wire [RDQ_TAG_W-1:0] cb_pipe_tag;

  // Early-commit decision of the divide in flight, and its E8 result
  input wire cb_early_mark;
  input wire [RDQ_CB_IDX_W-1:0] cb_early_index;
  input wire cb_div_arriving;

  // Load return write
  input wire ldq_wb_valid;
  input wire [RDQ_CB_IDX_W-1:0] ldq_wb_index;
  input wire [RDQ_DATA_W-1:0] ldq_wb_data;
  input wire ldq_wb_error;
  input wire [RDQ_PAR_W-1:0] ldq_wb_par;
  output wire [RDQ_TAG_W-1:0] cb_load_tag;

  // Operand parity result of E1, written in E2
  input wire cb_e1_write;
  input wire [RDQ_CB_IDX_W-1:0] cb_e1_index;
  input wire [RDQ_PSRC_S2:RDQ_PSRC_S0] cb_e1_psrc;

  // Operand reads at issue
  input wire [RDQ_CB_IDX_W-1:0] cb_read_index0;
  input wire [RDQ_CB_IDX_W-1:0] cb_read_index1;
  input wire [RDQ_CB_IDX_W-1:0] cb_read_index2;
  output wire cb_read_done0;
  output wire cb_read_done1;
  output wire cb_read_done2;
  output wire [RDQ_DATA_W-1:0] cb_read_data0;
  output wire [RDQ_DATA_W-1:0] cb_read_data1;
  output wire [RDQ_DATA_W-1:0] cb_read_data2;
  output wire [RDQ_PAR_W-1:0] cb_read_par0;
  output wire [RDQ_PAR_W-1:0] cb_read_par1;
  output wire [RDQ_PAR_W-1:0] cb_read_par2;

  // Head entry and commit
  input wire cb_commit;
  input wire [RDQ_FLAG_W-1:0] cb_trap_enables;
  input wire cb_rdcr_hold;
  output wire [RDQ_CB_DEPTH-1:0] cb_head_onehot;
  output wire cb_head_ready;
  output wire cb_head_trap;
  output wire cb_head_ready_trap;
  output wire cb_head_ready_write;
  output wire [RDQ_TAG_W-1:0] cb_head_tag;
  output wire [RDQ_REG_W-1:0] cb_head_dst;
  output wire cb_head_host_result;
  output wire cb_head_ill;
  output wire cb_head_load_error;
  output wire cb_head_rdcr;
  output wire cb_head_wrcr;
  output wire cb_head_store;
  output wire cb_head_early;
  output wire [RDQ_DATA_W-1:0] cb_head_data;
  output wire [RDQ_FLAG_W-1:0] cb_head_flags;
  output wire [RDQ_PAR_W-1:0] cb_head_par;
  output wire cb_head_error;
  output wire [RDQ_PSRC_W-1:0] cb_head_psrc;
  output wire [RDQ_CHK_W-1:0] cb_head_chk;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------
  // The head is also kept one-hot, always equal to the decode of cb_head_q.
  // The commit decision and the scoreboard clear select with it, so they do
  // not wait for the 16:1 muxes of the binary head and its large fan-out.
  localparam [RDQ_CB_DEPTH-1:0] CB_FIRST = {{(RDQ_CB_DEPTH - 1) {1'b0}}, 1'b1};

  reg [RDQ_CB_IDX_W-1:0] cb_head_q;
  reg [RDQ_CB_DEPTH-1:0] cb_head_onehot_q;
  reg [RDQ_CB_IDX_W-1:0] cb_tail_q;
  reg [    CB_CNT_W-1:0] cb_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cb_head_q        <= {RDQ_CB_IDX_W{1'b0}};
      cb_head_onehot_q <= CB_FIRST;
      cb_tail_q        <= {RDQ_CB_IDX_W{1'b0}};
      cb_count_q       <= {CB_CNT_W{1'b0}};
    end else if (cb_flush) begin
      cb_head_q        <= {RDQ_CB_IDX_W{1'b0}};
      cb_head_onehot_q <= CB_FIRST;
      cb_tail_q        <= {RDQ_CB_IDX_W{1'b0}};
      cb_count_q       <= {CB_CNT_W{1'b0}};
    end else begin
      if (cb_alloc) begin
        cb_tail_q <= cb_tail_q + 1'b1;
      end
      if (cb_commit) begin
        cb_head_q        <= cb_head_q + 1'b1;
        cb_head_onehot_q <= {cb_head_onehot_q[RDQ_CB_DEPTH-2:0], cb_head_onehot_q[RDQ_CB_DEPTH-1]};
      end
      if (cb_alloc != cb_commit) begin
        cb_count_q <= cb_alloc ? cb_count_q + 1'b1 : cb_count_q - 1'b1;
      end
    end
  end

  assign cb_tail        = cb_tail_q;
  assign cb_head_onehot = cb_head_onehot_q;
  assign cb_full        = (cb_count_q == RDQ_CB_DEPTH[CB_CNT_W-1:0]);
  assign cb_empty       = (cb_count_q == {CB_CNT_W{1'b0}});

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------
  wire [RDQ_CB_DEPTH-1:0] cb_valid;
  wire [RDQ_CB_DEPTH-1:0] cb_done;
  wire [RDQ_CB_DEPTH*RDQ_DATA_W-1:0] cb_data_all;
  wire [RDQ_CB_DEPTH*RDQ_FLAG_W-1:0] cb_flags_all;
  wire [RDQ_CB_DEPTH*RDQ_TAG_W-1:0] cb_tag_all;
  wire [RDQ_CB_DEPTH*RDQ_REG_W-1:0] cb_dst_all;
  wire [RDQ_CB_DEPTH-1:0] cb_write_reg_all;
  wire [RDQ_CB_DEPTH-1:0] cb_host_result_all;
  wire [RDQ_CB_DEPTH-1:0] cb_ill_all;
  wire [RDQ_CB_DEPTH-1:0] cb_load_error_all;
  wire [RDQ_CB_DEPTH-1:0] cb_rdcr_all;
  wire [RDQ_CB_DEPTH-1:0] cb_wrcr_all;
  wire [RDQ_CB_DEPTH-1:0] cb_div_all;
  wire [RDQ_CB_DEPTH-1:0] cb_store_all;
  wire [RDQ_CB_DEPTH-1:0] cb_early_all;
  wire [RDQ_CB_DEPTH*RDQ_PAR_W-1:0] cb_par_all;
  wire [RDQ_CB_DEPTH*RDQ_PSRC_W-1:0] cb_psrc_all;
  wire [RDQ_CB_DEPTH*RDQ_CHK_W-1:0] cb_chk_all;
  wire [RDQ_CB_DEPTH-1:0] cb_error_all;
  wire [RDQ_CB_DEPTH-1:0] cb_par_trap_all;
  wire [RDQ_CB_DEPTH-1:0] cb_e1_all;

  // Host words of the written result against their parity
  wire cb_pipe_host_bad = (^cb_pipe_data[RDQ_WORD_W-1:0] != cb_pipe_par[0]) ||
      (^cb_pipe_data[2*RDQ_WORD_W-1:RDQ_WORD_W] != cb_pipe_par[1]);

  genvar entry;
  generate
    for (entry = 0; entry < RDQ_CB_DEPTH; entry = entry + 1) begin : gen_entry
      reg valid_q;
      reg done_q;
      reg write_reg_q;
      reg host_result_q;
      reg ill_q;
      reg load_error_q;
      reg rdcr_q;
      reg wrcr_q;
      reg div_q;
      reg store_q;
      reg early_q;
      reg [RDQ_TAG_W-1:0] tag_q;
      reg [RDQ_REG_W-1:0] dst_q;
      reg [RDQ_DATA_W-1:0] data_q;
      reg [RDQ_FLAG_W-1:0] flags_q;
      reg [RDQ_PAR_W-1:0] par_q;
      reg [RDQ_PSRC_S2:RDQ_PSRC_S0] par_mask_q;
      reg [RDQ_CHK_W-1:0] chk_mask_q;
      reg e1_q;

      wire alloc_hit = cb_alloc && (cb_tail_q == entry);
      wire commit_hit = cb_commit && cb_head_onehot_q[entry];
      wire pipe_hit = cb_pipe_wb && (cb_pipe_index == entry) && valid_q;
      wire early_hit = cb_early_mark && (cb_early_index == entry) && valid_q;
      wire load_hit = ldq_wb_valid && (ldq_wb_index == entry) && valid_q;
      wire e1_hit = cb_e1_write && (cb_e1_index == entry) && valid_q;

      // Valid and done
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          done_q  <= 1'b0;
        end else if (cb_flush) begin
          valid_q <= 1'b0;
          done_q  <= 1'b0;
        end else if (alloc_hit) begin
          valid_q <= 1'b1;
          done_q  <= cb_alloc_ill;
        end else if (commit_hit) begin
          valid_q <= 1'b0;
          done_q  <= 1'b0;
        end else if (pipe_hit || load_hit) begin
          done_q <= 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          early_q <= 1'b0;
        end else if (alloc_hit) begin
          early_q <= 1'b0;
        end else if (early_hit) begin
          early_q <= 1'b1;
        end
      end

      // Fields known at issue
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_reg_q   <= 1'b0;
          host_result_q <= 1'b0;
          ill_q         <= 1'b0;
          rdcr_q        <= 1'b0;
          wrcr_q        <= 1'b0;
          div_q         <= 1'b0;
          store_q       <= 1'b0;
        end else if (alloc_hit) begin
          write_reg_q   <= cb_alloc_write_reg;
          host_result_q <= cb_alloc_host_result;
          ill_q         <= cb_alloc_ill;
          rdcr_q        <= cb_alloc_rdcr;
          wrcr_q        <= cb_alloc_wrcr;
          div_q         <= cb_alloc_div;
          store_q       <= cb_alloc_store;
        end
      end

      always @(posedge clk) begin
        if (alloc_hit) begin
          tag_q <= cb_alloc_tag;
          dst_q <= cb_alloc_dst;
        end
      end

      // Result
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          load_error_q <= 1'b0;
        end else if (alloc_hit) begin
          load_error_q <= 1'b0;
        end else if (load_hit) begin
          load_error_q <= ldq_wb_error;
        end
      end

      always @(posedge clk) begin
        if (pipe_hit) begin
          data_q  <= cb_pipe_data;
          par_q   <= cb_pipe_par;
          flags_q <= cb_pipe_flags;
        end else if (load_hit) begin
          data_q  <= ldq_wb_data;
          par_q   <= ldq_wb_par;
          flags_q <= {RDQ_FLAG_W{1'b0}};
        end
      end

      // Error masks, and whether the E1 parity result has arrived
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          par_mask_q <= {(RDQ_PSRC_S2 - RDQ_PSRC_S0 + 1) {1'b0}};
          chk_mask_q <= {RDQ_CHK_W{1'b0}};
          e1_q       <= 1'b0;
        end else if (alloc_hit) begin
          par_mask_q <= {(RDQ_PSRC_S2 - RDQ_PSRC_S0 + 1) {1'b0}};
          chk_mask_q <= {RDQ_CHK_W{1'b0}};
          e1_q       <= !cb_alloc_checked;
        end else begin
          if (e1_hit) begin
            par_mask_q <= cb_e1_psrc;
            e1_q       <= 1'b1;
          end
          if (pipe_hit) begin
            chk_mask_q <= cb_pipe_chk;
          end else if (load_hit) begin
            chk_mask_q <= {RDQ_CHK_W{1'b0}};
          end
        end
      end

      // Host words check
      // The words that leave in retire_host are checked against their
      // parity every cycle and the result is registered, because the parity
      // tree in front of the trap decision missed the clock. A write checks
      // the incoming words, so a bad word is seen from the first cycle it is
      // held, and only a flip in the commit cycle itself goes unseen.
      reg host_bad_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          host_bad_q <= 1'b0;
        end else if (pipe_hit) begin
          host_bad_q <= cb_pipe_host_bad;
        end else if (load_hit) begin
          host_bad_q <= 1'b0;
        end else begin
          host_bad_q <= (^data_q[RDQ_WORD_W-1:0] != par_q[0]) ||
              (^data_q[2*RDQ_WORD_W-1:RDQ_WORD_W] != par_q[1]);
        end
      end

      wire entry_fail = done_q && host_result_q && host_bad_q;
      wire [RDQ_PSRC_W-1:0] psrc = {entry_fail, par_mask_q};

      assign cb_valid[entry]                            = valid_q;
      assign cb_done[entry]                             = done_q;
      assign cb_write_reg_all[entry]                    = write_reg_q;
      assign cb_host_result_all[entry]                  = host_result_q;
      assign cb_ill_all[entry]                          = ill_q;
      assign cb_load_error_all[entry]                   = load_error_q;
      assign cb_rdcr_all[entry]                         = rdcr_q;
      assign cb_wrcr_all[entry]                         = wrcr_q;
      assign cb_div_all[entry]                          = div_q;
      assign cb_store_all[entry]                        = store_q;
      assign cb_early_all[entry]                        = early_q;
      assign cb_tag_all[entry*RDQ_TAG_W+:RDQ_TAG_W]     = tag_q;
      assign cb_dst_all[entry*RDQ_REG_W+:RDQ_REG_W]     = dst_q;
      assign cb_data_all[entry*RDQ_DATA_W+:RDQ_DATA_W]  = data_q;
      assign cb_flags_all[entry*RDQ_FLAG_W+:RDQ_FLAG_W] = flags_q;
      assign cb_par_all[entry*RDQ_PAR_W+:RDQ_PAR_W]     = par_q;
      assign cb_psrc_all[entry*RDQ_PSRC_W+:RDQ_PSRC_W]  = psrc;
      assign cb_chk_all[entry*RDQ_CHK_W+:RDQ_CHK_W]     = chk_mask_q;
      assign cb_error_all[entry]                        = |psrc || |chk_mask_q;
      assign cb_par_trap_all[entry]                     = valid_q && |par_mask_q;
      assign cb_e1_all[entry]                           = e1_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Commit terms
  // --------------------------------------------------------------------------
  // Every entry forms its own terms, so the head select comes last. A
  // divide cleared for early commit is ready before it is done, except in
  // the cycle its result leaves E8, when it commits normally one cycle later.
  wire [RDQ_CB_DEPTH-1:0] cb_done_all = cb_valid & cb_done & ~(cb_rdcr_all & {RDQ_CB_DEPTH{cb_rdcr_hold}});
  // An early commit also waits for the operand parity result of E1, and an
  // operand parity error traps without waiting for the result.
  wire [RDQ_CB_DEPTH-1:0] cb_undone_early_all = cb_valid & cb_div_all & cb_early_all & ~cb_done &
      cb_e1_all & ~cb_par_trap_all & {RDQ_CB_DEPTH{!cb_div_arriving}};
  wire [RDQ_CB_DEPTH-1:0] cb_trap_ready_all = cb_done_all | cb_par_trap_all;
  wire [RDQ_CB_DEPTH-1:0] cb_ready_all = cb_trap_ready_all | cb_undone_early_all;
  wire [RDQ_CB_DEPTH-1:0] cb_trap_all;

  generate
    for (entry = 0; entry < RDQ_CB_DEPTH; entry = entry + 1) begin : gen_trap
      assign cb_trap_all[entry] = cb_error_all[entry] || cb_ill_all[entry] ||
          cb_load_error_all[entry] ||
          (cb_done[entry] && (|(cb_flags_all[entry*RDQ_FLAG_W+:RDQ_FLAG_W] & cb_trap_enables)));
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Operand reads
  // --------------------------------------------------------------------------
  assign cb_read_done0 = cb_done[cb_read_index0];
  assign cb_read_done1 = cb_done[cb_read_index1];
  assign cb_read_done2 = cb_done[cb_read_index2];
  assign cb_read_data0 = cb_data_all[cb_read_index0*RDQ_DATA_W+:RDQ_DATA_W];
  assign cb_read_data1 = cb_data_all[cb_read_index1*RDQ_DATA_W+:RDQ_DATA_W];
  assign cb_read_data2 = cb_data_all[cb_read_index2*RDQ_DATA_W+:RDQ_DATA_W];
  assign cb_read_par0 = cb_par_all[cb_read_index0*RDQ_PAR_W+:RDQ_PAR_W];
  assign cb_read_par1 = cb_par_all[cb_read_index1*RDQ_PAR_W+:RDQ_PAR_W];
  assign cb_read_par2 = cb_par_all[cb_read_index2*RDQ_PAR_W+:RDQ_PAR_W];

  // --------------------------------------------------------------------------
  // Head
  // --------------------------------------------------------------------------
  // Commit decision and register write, one-hot select
  assign cb_head_ready = |(cb_head_onehot_q & cb_ready_all);
  assign cb_head_trap = |(cb_head_onehot_q & cb_trap_all);
  assign cb_head_ready_trap = |(cb_head_onehot_q & cb_trap_ready_all & cb_trap_all);
  assign cb_head_ready_write = |(cb_head_onehot_q & cb_done_all & ~cb_trap_all & cb_write_reg_all);
  assign cb_head_early = |(cb_head_onehot_q & cb_undone_early_all);
  assign cb_head_error = |(cb_head_onehot_q & cb_error_all);

  genvar dst_bit;
  generate
    for (dst_bit = 0; dst_bit < RDQ_REG_W; dst_bit = dst_bit + 1) begin : gen_head_dst
      wire [RDQ_CB_DEPTH-1:0] bits;

      for (entry = 0; entry < RDQ_CB_DEPTH; entry = entry + 1) begin : gen_entry_bit
        assign bits[entry] = cb_dst_all[entry*RDQ_REG_W+dst_bit];
      end

      assign cb_head_dst[dst_bit] = |(cb_head_onehot_q & bits);
    end
  endgenerate

  // Report fields, binary select
  assign cb_head_tag         = cb_tag_all[cb_head_q*RDQ_TAG_W+:RDQ_TAG_W];
  assign cb_head_host_result = cb_host_result_all[cb_head_q];
  assign cb_head_ill         = cb_ill_all[cb_head_q];
  assign cb_head_load_error  = cb_load_error_all[cb_head_q];
  assign cb_head_rdcr        = cb_rdcr_all[cb_head_q];
  assign cb_head_wrcr        = cb_wrcr_all[cb_head_q];
  assign cb_head_store       = cb_store_all[cb_head_q];
  assign cb_head_data        = cb_data_all[cb_head_q*RDQ_DATA_W+:RDQ_DATA_W];
  assign cb_head_flags       = cb_flags_all[cb_head_q*RDQ_FLAG_W+:RDQ_FLAG_W];
  assign cb_head_par         = cb_par_all[cb_head_q*RDQ_PAR_W+:RDQ_PAR_W];
  assign cb_head_psrc        = cb_psrc_all[cb_head_q*RDQ_PSRC_W+:RDQ_PSRC_W];
  assign cb_head_chk         = cb_chk_all[cb_head_q*RDQ_CHK_W+:RDQ_CHK_W];

  // Tag of the pipeline write, for the observation nets
  assign cb_pipe_tag         = cb_tag_all[cb_pipe_index*RDQ_TAG_W+:RDQ_TAG_W];
  assign cb_load_tag         = cb_tag_all[ldq_wb_index*RDQ_TAG_W+:RDQ_TAG_W];

endmodule
