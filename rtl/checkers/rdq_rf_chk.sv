// ============================================================================
// rdq_rf_chk.sv : assertions on the memory queues and L1 port
// ============================================================================

module rdq_rf_chk (
    clk,
    rst_n,
    iss_ld_alloc,
    iss_ld_index,
    iss_ld_addr,
    iss_ld_size,
    iss_st_alloc,
    iss_st_addr,
    iss_st_size,
    iss_st_commit,
    iss_st_data,
    iss_flush,
    rf_lq_full,
    rf_sq_full,
    ldq_wb_valid,
    ldq_wb_index,
    rf_st_accept,
    mreq_valid,
    mreq_ready,
    mreq_write,
    mreq_size,
    mreq_addr,
    mreq_tag,
    mreq_wdata,
    mrsp_valid,
    mrsp_tag,
    lq_alloc_onehot
);

  `include "rdq_defs.vh"

  localparam integer CHK_MREQ_W = 1 + RDQ_MSIZE_W + RDQ_ADDR_W + RDQ_MTAG_W + RDQ_DATA_W;
  localparam integer CHK_PTR_W = RDQ_SQ_IDX_W + 1;

  input logic clk;
  input logic rst_n;

  // Issue, commit and trap
  input logic iss_ld_alloc;
  input logic [RDQ_CB_IDX_W-1:0] iss_ld_index;
  input logic [RDQ_ADDR_W-1:0] iss_ld_addr;
  input logic [RDQ_MSIZE_W-1:0] iss_ld_size;
  input logic iss_st_alloc;
  input logic [RDQ_ADDR_W-1:0] iss_st_addr;
  input logic [RDQ_MSIZE_W-1:0] iss_st_size;
  input logic iss_st_commit;
  input logic [RDQ_DATA_W-1:0] iss_st_data;
  input logic iss_flush;
  input logic rf_lq_full;
  input logic rf_sq_full;
  input logic ldq_wb_valid;
  input logic [RDQ_CB_IDX_W-1:0] ldq_wb_index;
  input logic rf_st_accept;

  // L1 port
  input logic mreq_valid;
  input logic mreq_ready;
  input logic mreq_write;
  input logic [RDQ_MSIZE_W-1:0] mreq_size;
  input logic [RDQ_ADDR_W-1:0] mreq_addr;
  input logic [RDQ_MTAG_W-1:0] mreq_tag;
  input logic [RDQ_DATA_W-1:0] mreq_wdata;
  input logic mrsp_valid;
  input logic [RDQ_MTAG_W-1:0] mrsp_tag;

  // Entry taken by an allocating load
  input logic [RDQ_LQ_DEPTH-1:0] lq_alloc_onehot;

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
  // Byte ranges
  // --------------------------------------------------------------------------
  function automatic logic [RDQ_ADDR_W:0] chk_end(input logic [RDQ_ADDR_W-1:0] addr,
                                                  input logic [RDQ_MSIZE_W-1:0] size);
    chk_end = {1'b0, addr} + ((RDQ_ADDR_W + 1)'(4) << size);
  endfunction

  function automatic logic chk_overlap(
      input logic [RDQ_ADDR_W-1:0] addr_a, input logic [RDQ_MSIZE_W-1:0] size_a,
      input logic [RDQ_ADDR_W-1:0] addr_b, input logic [RDQ_MSIZE_W-1:0] size_b);
    chk_overlap = ({1'b0, addr_a} < chk_end(addr_b, size_b)) &&
        ({1'b0, addr_b} < chk_end(addr_a, size_a));
  endfunction

  function automatic logic [RDQ_DATA_W-1:0] chk_mask(input logic [RDQ_MSIZE_W-1:0] size);
    chk_mask = (size == RDQ_MSIZE_16) ? '1 : ((RDQ_DATA_W'(1) << (32 << size)) - 1'b1);
  endfunction

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  wire                   chk_accept = mreq_valid && mreq_ready;
  wire                   chk_ld_accept = chk_accept && !mreq_write;
  wire                   chk_st_accept = chk_accept && mreq_write;
  wire                   chk_ld_alloc = iss_ld_alloc && !iss_flush;
  wire                   chk_st_alloc = iss_st_alloc && !iss_flush;

  logic [RDQ_MTAG_W-1:0] chk_alloc_tag;
  logic                  chk_offered_q;

  always_comb begin
    chk_alloc_tag = '0;
    for (int tag = 0; tag < RDQ_LQ_DEPTH; tag++) begin
      if (lq_alloc_onehot[tag]) begin
        chk_alloc_tag = RDQ_MTAG_W'(tag);
      end
    end
  end

  // Stores in program order
  logic [CHK_PTR_W-1:0] chk_st_head;
  logic [CHK_PTR_W-1:0] chk_st_commit;
  logic [CHK_PTR_W-1:0] chk_st_tail;
  logic [RDQ_ADDR_W-1:0] chk_st_addr[RDQ_SQ_DEPTH];
  logic [RDQ_MSIZE_W-1:0] chk_st_size[RDQ_SQ_DEPTH];
  logic [RDQ_DATA_W-1:0] chk_st_data[RDQ_SQ_DEPTH];

  wire [RDQ_SQ_IDX_W-1:0] chk_st_head_index = chk_st_head[RDQ_SQ_IDX_W-1:0];
  wire [CHK_PTR_W-1:0] chk_st_commit_next = chk_st_commit + CHK_PTR_W'(iss_st_commit);

  // Loads by tag
  logic [RDQ_LQ_DEPTH-1:0] chk_due;
  logic [RDQ_LQ_DEPTH-1:0] chk_discarded;
  logic [RDQ_CB_IDX_W-1:0] chk_index[RDQ_LQ_DEPTH];
  logic [RDQ_SQ_DEPTH-1:0] chk_blocked[RDQ_LQ_DEPTH];
  logic [RDQ_SQ_DEPTH-1:0] chk_queued;
  logic [RDQ_SQ_DEPTH-1:0] chk_probe;

  always_comb begin
    chk_queued = '0;
    chk_probe  = '0;
    for (int slot = 0; slot < RDQ_SQ_DEPTH; slot++) begin
      chk_queued[slot] = CHK_PTR_W'(RDQ_SQ_IDX_W'(slot) - chk_st_head_index) <
          (chk_st_tail - chk_st_head);
      chk_probe[slot] = chk_queued[slot] &&
          chk_overlap(chk_st_addr[slot], chk_st_size[slot], iss_ld_addr, iss_ld_size);
    end
  end

  wire [RDQ_SQ_DEPTH-1:0] chk_st_leave = chk_st_accept ? (RDQ_SQ_DEPTH'(1) << chk_st_head_index) :
      '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_st_head   <= '0;
      chk_st_commit <= '0;
      chk_st_tail   <= '0;
      chk_due       <= '0;
      chk_discarded <= '0;
      chk_offered_q <= 1'b0;
      for (int tag = 0; tag < RDQ_LQ_DEPTH; tag++) begin
        chk_blocked[tag] <= '0;
      end
    end else begin
      chk_offered_q <= mreq_valid && !mreq_ready;

      // Store order
      if (chk_st_alloc) begin
        chk_st_addr[chk_st_tail[RDQ_SQ_IDX_W-1:0]] <= iss_st_addr;
        chk_st_size[chk_st_tail[RDQ_SQ_IDX_W-1:0]] <= iss_st_size;
      end
      if (iss_st_commit) begin
        chk_st_data[chk_st_commit[RDQ_SQ_IDX_W-1:0]] <= iss_st_data;
      end
      chk_st_commit <= chk_st_commit_next;
      if (iss_flush) begin
        chk_st_tail <= chk_st_commit_next;
      end else if (chk_st_alloc) begin
        chk_st_tail <= chk_st_tail + 1'b1;
      end
      if (chk_st_accept) begin
        chk_st_head <= chk_st_head + 1'b1;
      end

      // Loads, their blocking stores and their discard
      for (int tag = 0; tag < RDQ_LQ_DEPTH; tag++) begin
        chk_blocked[tag] <= chk_blocked[tag] & ~chk_st_leave;
      end
      if (iss_flush) begin
        chk_discarded <= '1;
      end
      if (chk_ld_accept) begin
        chk_due[mreq_tag] <= 1'b1;
      end
      if (mrsp_valid && chk_due[mrsp_tag]) begin
        chk_due[mrsp_tag] <= 1'b0;
      end
      if (chk_ld_alloc) begin
        chk_index[chk_alloc_tag]     <= iss_ld_index;
        chk_blocked[chk_alloc_tag]   <= chk_probe & ~chk_st_leave;
        chk_discarded[chk_alloc_tag] <= 1'b0;
      end
    end
  end

  // Write-back expected from the response of this cycle
  logic                    chk_wb_expect_q;
  logic [RDQ_CB_IDX_W-1:0] chk_wb_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wb_expect_q <= 1'b0;
      chk_wb_index_q  <= '0;
    end else begin
      chk_wb_expect_q <= mrsp_valid && chk_due[mrsp_tag] && !chk_discarded[mrsp_tag] && !iss_flush;
      chk_wb_index_q  <= chk_index[mrsp_tag];
    end
  end

  // --------------------------------------------------------------------------
  // Request port
  // --------------------------------------------------------------------------
  wire [CHK_MREQ_W-1:0] chk_fields = {mreq_write, mreq_size, mreq_addr, mreq_tag, mreq_wdata};
  wire chk_new_load = mreq_valid && !mreq_write && !chk_offered_q;

  a_mreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !$past(
      rst_n
  ) || !$past(
      mreq_valid && !mreq_ready
  ) || (mreq_valid && chk_fields == $past(
      chk_fields
  )));

  a_mreq_reset :
  assert property (@(posedge clk) disable iff (!chk_reset_seen) !rst_n |-> !mreq_valid);

  a_mreq_first :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      $past(rst_n) || !mreq_valid);

  a_mreq_size :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !mreq_valid || (mreq_size <= RDQ_MSIZE_16 &&
      (mreq_addr & RDQ_ADDR_W'(chk_end(
      '0, mreq_size
  ) - 1'b1)) == '0));

  a_st_accept :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rf_st_accept == chk_st_accept);

  // --------------------------------------------------------------------------
  // Loads
  // --------------------------------------------------------------------------
  a_ld_tag_unique :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_ld_accept || !chk_due[mreq_tag]);

  a_ld_after_store :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_new_load || chk_blocked[mreq_tag] == '0);

  a_ld_wb_live :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      ldq_wb_valid == chk_wb_expect_q);

  a_ld_wb_index :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !ldq_wb_valid || ldq_wb_index == chk_wb_index_q);

  a_lq_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(iss_ld_alloc && rf_lq_full));

  a_lq_alloc_single :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !iss_ld_alloc || $onehot(lq_alloc_onehot));

  // --------------------------------------------------------------------------
  // Stores
  // --------------------------------------------------------------------------
  a_st_committed :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_st_accept || chk_st_head != chk_st_commit);

  a_st_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_st_accept || (mreq_addr == chk_st_addr[chk_st_head_index] &&
      mreq_size == chk_st_size[chk_st_head_index] && mreq_tag == '0 &&
      mreq_wdata == (chk_st_data[chk_st_head_index] & chk_mask(
      mreq_size
  ))));

  a_sq_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(iss_st_alloc && rf_sq_full));

endmodule

bind rdq_rf_mem rdq_rf_chk u_rf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .iss_ld_alloc   (iss_ld_alloc),
    .iss_ld_index   (iss_ld_index),
    .iss_ld_addr    (iss_ld_addr),
    .iss_ld_size    (iss_ld_size),
    .iss_st_alloc   (iss_st_alloc),
    .iss_st_addr    (iss_st_addr),
    .iss_st_size    (iss_st_size),
    .iss_st_commit  (iss_st_commit),
    .iss_st_data    (iss_st_data),
    .iss_flush      (iss_flush),
    .rf_lq_full     (rf_lq_full),
    .rf_sq_full     (rf_sq_full),
    .ldq_wb_valid   (ldq_wb_valid),
    .ldq_wb_index   (ldq_wb_index),
    .rf_st_accept   (rf_st_accept),
    .mreq_valid     (mreq_valid),
    .mreq_ready     (mreq_ready),
    .mreq_write     (mreq_write),
    .mreq_size      (mreq_size),
    .mreq_addr      (mreq_addr),
    .mreq_tag       (mreq_tag),
    .mreq_wdata     (mreq_wdata),
    .mrsp_valid     (mrsp_valid),
    .mrsp_tag       (mrsp_tag),
    .lq_alloc_onehot(u_lq.lq_free_first)
);
