// ============================================================================
// rdq_rf_chk.sv : assertions on the register file, queues and L1 port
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
    iss_st_par,
    iss_flush,
    rf_lq_full,
    rf_sq_full,
    ldq_wb_valid,
    ldq_wb_index,
    ldq_wb_data,
    ldq_wb_par,
    rf_st_accept,
    rf_st_error,
    mreq_valid,
    mreq_ready,
    mreq_write,
    mreq_size,
    mreq_addr,
    mreq_tag,
    mreq_wdata,
    mrsp_valid,
    mrsp_data,
    mrsp_tag,
    req_wdata,
    req_wpar,
    sq_data_all,
    sq_par_all,
    lq_alloc_onehot,
    rf_raddr,
    rf_rdata,
    rf_rpar,
    rf_wen0,
    rf_waddr0,
    rf_wdata0,
    rf_wpar0,
    rf_wen1,
    rf_waddr1,
    rf_wdata1,
    rf_wpar1,
    rf_array,
    rf_par_array
);

  `include "rdq_defs.vh"

  localparam integer CHK_MREQ_W = 1 + RDQ_MSIZE_W + RDQ_ADDR_W + RDQ_MTAG_W + RDQ_DATA_W;
  localparam integer CHK_PTR_W = RDQ_SQ_IDX_W + 1;
  localparam integer CHK_READS = 3;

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
  input logic [RDQ_PAR_W-1:0] iss_st_par;
  input logic iss_flush;
  input logic rf_lq_full;
  input logic rf_sq_full;
  input logic ldq_wb_valid;
  input logic [RDQ_CB_IDX_W-1:0] ldq_wb_index;
  input logic [RDQ_DATA_W-1:0] ldq_wb_data;
  input logic [RDQ_PAR_W-1:0] ldq_wb_par;
  input logic rf_st_accept;
  input logic rf_st_error;

  // L1 port
  input logic mreq_valid;
  input logic mreq_ready;
  input logic mreq_write;
  input logic [RDQ_MSIZE_W-1:0] mreq_size;
  input logic [RDQ_ADDR_W-1:0] mreq_addr;
  input logic [RDQ_MTAG_W-1:0] mreq_tag;
  input logic [RDQ_DATA_W-1:0] mreq_wdata;
  input logic mrsp_valid;
  input logic [RDQ_DATA_W-1:0] mrsp_data;
  input logic [RDQ_MTAG_W-1:0] mrsp_tag;

  // Held copies of the write data: request register and store queue entries
  input logic [RDQ_DATA_W-1:0] req_wdata;
  input logic [RDQ_PAR_W-1:0] req_wpar;
  input logic [RDQ_SQ_DEPTH*RDQ_DATA_W-1:0] sq_data_all;
  input logic [RDQ_SQ_DEPTH*RDQ_PAR_W-1:0] sq_par_all;

  // Entry taken by an allocating load
  input logic [RDQ_LQ_DEPTH-1:0] lq_alloc_onehot;

  // Register read ports, port 0 lowest
  input logic [CHK_READS*RDQ_REG_W-1:0] rf_raddr;
  input logic [CHK_READS*RDQ_DATA_W-1:0] rf_rdata;
  input logic [CHK_READS*RDQ_PAR_W-1:0] rf_rpar;

  // Register write ports
  input logic rf_wen0;
  input logic [RDQ_REG_W-1:0] rf_waddr0;
  input logic [RDQ_DATA_W-1:0] rf_wdata0;
  input logic [RDQ_PAR_W-1:0] rf_wpar0;
  input logic rf_wen1;
  input logic [RDQ_REG_W-1:0] rf_waddr1;
  input logic [RDQ_DATA_W-1:0] rf_wdata1;
  input logic [RDQ_PAR_W-1:0] rf_wpar1;

  // Register flops
  input logic [RDQ_NREG*RDQ_DATA_W-1:0] rf_array;
  input logic [RDQ_NREG*RDQ_PAR_W-1:0] rf_par_array;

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
  // Byte ranges and parity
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

  function automatic logic [RDQ_PAR_W-1:0] chk_words(input logic [RDQ_MSIZE_W-1:0] size);
    chk_words = (size == RDQ_MSIZE_16) ? '1 : ((RDQ_PAR_W'(1) << (1 << size)) - 1'b1);
  endfunction

  function automatic logic [RDQ_PAR_W-1:0] chk_parity(input logic [RDQ_DATA_W-1:0] data);
    for (int word = 0; word < RDQ_PAR_W; word++) begin
      chk_parity[word] = ^data[word*RDQ_WORD_W+:RDQ_WORD_W];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  wire                   chk_accept = mreq_valid && mreq_ready;
  wire                   chk_ld_accept = chk_accept && !mreq_write;
  wire                   chk_st_accept = chk_accept && mreq_write;
  wire                   chk_ld_alloc = iss_ld_alloc && !iss_flush;
  wire                   chk_st_alloc = iss_st_alloc && !iss_flush;
  wire                   chk_st_offered = mreq_valid && mreq_write;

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
  logic [RDQ_PAR_W-1:0] chk_st_par[RDQ_SQ_DEPTH];

  wire [RDQ_SQ_IDX_W-1:0] chk_st_head_index = chk_st_head[RDQ_SQ_IDX_W-1:0];
  wire [CHK_PTR_W-1:0] chk_st_commit_next = chk_st_commit + CHK_PTR_W'(iss_st_commit);

  // Data check of every entry as it is held now, on the words of its size
  logic [RDQ_SQ_DEPTH-1:0] chk_entry_ok;
  logic [RDQ_SQ_DEPTH-1:0] chk_entry_ok_q;

  always_comb begin
    for (int slot = 0; slot < RDQ_SQ_DEPTH; slot++) begin
      chk_entry_ok[slot] = ((chk_parity(sq_data_all[slot*RDQ_DATA_W+:RDQ_DATA_W]) ^
          sq_par_all[slot*RDQ_PAR_W+:RDQ_PAR_W]) & chk_words(chk_st_size[slot])) == '0;
    end
  end

  // The oldest committed store is dropped when none is offered and its data
  // fails the check. It leaves the queue like an accepted store.
  wire chk_st_drop = (chk_st_head != chk_st_commit) && !chk_st_offered &&
      !chk_entry_ok[chk_st_head_index];
  wire chk_st_leaves = chk_st_accept || chk_st_drop;

  // The two copies of the offered store, word by word
  wire [RDQ_PAR_W-1:0] chk_head_words = chk_words(chk_st_size[chk_st_head_index]);
  wire [RDQ_DATA_W-1:0] chk_sq_copy = sq_data_all[chk_st_head_index*RDQ_DATA_W+:RDQ_DATA_W] &
      chk_mask(chk_st_size[chk_st_head_index]);
  wire [RDQ_PAR_W-1:0] chk_sq_copy_par = sq_par_all[chk_st_head_index*RDQ_PAR_W+:RDQ_PAR_W] &
      chk_head_words;
  wire [RDQ_PAR_W-1:0] chk_sq_ok = ~(chk_parity(chk_sq_copy) ^ chk_sq_copy_par);
  wire [RDQ_PAR_W-1:0] chk_req_ok = ~(chk_parity(req_wdata) ^ req_wpar);
  wire [RDQ_PAR_W-1:0] chk_both_bad = ~chk_sq_ok & ~chk_req_ok;
  logic [RDQ_PAR_W-1:0] chk_word_sourced;

  always_comb begin
    for (int word = 0; word < RDQ_PAR_W; word++) begin
      chk_word_sourced[word] = chk_both_bad[word] ||
          (chk_req_ok[word] && mreq_wdata[word*RDQ_WORD_W+:RDQ_WORD_W] ==
          req_wdata[word*RDQ_WORD_W+:RDQ_WORD_W]) ||
          (chk_sq_ok[word] && mreq_wdata[word*RDQ_WORD_W+:RDQ_WORD_W] ==
          chk_sq_copy[word*RDQ_WORD_W+:RDQ_WORD_W]);
    end
  end

  // Both copies of a word bad while offered is an error in the first such
  // cycle of the store, accepted in that cycle or not. The data judged at
  // acceptance is left out once that has happened.
  logic chk_lost_q;
  logic chk_error_seen_q;

  wire chk_lost_now = chk_st_offered && chk_both_bad != '0;
  wire chk_lost_first = chk_lost_now && !chk_lost_q;
  wire chk_st_lost = chk_lost_now || chk_lost_q;
  wire chk_st_error_expect = chk_st_drop || chk_lost_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_lost_q       <= 1'b0;
      chk_error_seen_q <= 1'b0;
    end else begin
      chk_lost_q       <= chk_st_lost && chk_st_offered && !chk_st_accept;
      chk_error_seen_q <= (chk_error_seen_q || rf_st_error) && chk_st_offered && !chk_st_accept;
    end
  end

  // Loads by tag
  logic [RDQ_LQ_DEPTH-1:0] chk_due;
  logic [RDQ_LQ_DEPTH-1:0] chk_discarded;
  logic [RDQ_CB_IDX_W-1:0] chk_index[RDQ_LQ_DEPTH];
  logic [RDQ_MSIZE_W-1:0] chk_ld_size[RDQ_LQ_DEPTH];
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

  wire [RDQ_SQ_DEPTH-1:0] chk_st_leave = chk_st_leaves ? (RDQ_SQ_DEPTH'(1) << chk_st_head_index) :
      '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_st_head    <= '0;
      chk_st_commit  <= '0;
      chk_st_tail    <= '0;
      chk_due        <= '0;
      chk_discarded  <= '0;
      chk_offered_q  <= 1'b0;
      chk_entry_ok_q <= '1;
      for (int tag = 0; tag < RDQ_LQ_DEPTH; tag++) begin
        chk_blocked[tag] <= '0;
      end
    end else begin
      chk_offered_q  <= mreq_valid && !mreq_ready;
      chk_entry_ok_q <= chk_entry_ok;

      // Store order
      if (chk_st_alloc) begin
        chk_st_addr[chk_st_tail[RDQ_SQ_IDX_W-1:0]] <= iss_st_addr;
        chk_st_size[chk_st_tail[RDQ_SQ_IDX_W-1:0]] <= iss_st_size;
      end
      if (iss_st_commit) begin
        chk_st_data[chk_st_commit[RDQ_SQ_IDX_W-1:0]] <= iss_st_data;
        chk_st_par[chk_st_commit[RDQ_SQ_IDX_W-1:0]]  <= iss_st_par;
      end
      chk_st_commit <= chk_st_commit_next;
      if (iss_flush) begin
        chk_st_tail <= chk_st_commit_next;
      end else if (chk_st_alloc) begin
        chk_st_tail <= chk_st_tail + 1'b1;
      end
      if (chk_st_leaves) begin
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
        chk_ld_size[chk_alloc_tag]   <= iss_ld_size;
        chk_blocked[chk_alloc_tag]   <= chk_probe & ~chk_st_leave;
        chk_discarded[chk_alloc_tag] <= 1'b0;
      end
    end
  end

  // Write-back expected from the response of this cycle
  logic                    chk_wb_expect_q;
  logic [RDQ_CB_IDX_W-1:0] chk_wb_index_q;
  logic [   RDQ_PAR_W-1:0] chk_wb_par_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wb_expect_q <= 1'b0;
      chk_wb_index_q  <= '0;
      chk_wb_par_q    <= '0;
    end else begin
      chk_wb_expect_q <= mrsp_valid && chk_due[mrsp_tag] && !chk_discarded[mrsp_tag] && !iss_flush;
      chk_wb_index_q  <= chk_index[mrsp_tag];
      chk_wb_par_q    <= chk_parity(mrsp_data & chk_mask(chk_ld_size[mrsp_tag]));
    end
  end

  // --------------------------------------------------------------------------
  // Request port
  // --------------------------------------------------------------------------
  // Write data lost in both copies of a word is not held, so the hold check
  // leaves the data out while that is so.
  wire [CHK_MREQ_W-RDQ_DATA_W-1:0] chk_fields = {mreq_write, mreq_size, mreq_addr, mreq_tag};
  wire chk_data_held = chk_both_bad == '0;
  wire chk_new_load = mreq_valid && !mreq_write && !chk_offered_q;
  wire chk_new_store = chk_st_offered && !chk_offered_q;

  a_mreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !$past(
      rst_n
  ) || !$past(
      mreq_valid && !mreq_ready
  ) || (mreq_valid && chk_fields == $past(
      chk_fields
  ) && (!chk_data_held || !$past(
      chk_data_held
  ) || mreq_wdata == $past(
      mreq_wdata
  ))));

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
      rf_st_accept == chk_st_leaves);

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

  // The data is judged only when both copies of every word stayed good.
  a_st_order :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_st_accept || (mreq_addr == chk_st_addr[chk_st_head_index] &&
      mreq_size == chk_st_size[chk_st_head_index] && mreq_tag == '0 &&
      (chk_st_lost || mreq_wdata == (chk_st_data[chk_st_head_index] & chk_mask(
      mreq_size
  )))));

  a_sq_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !(iss_st_alloc && rf_sq_full));

  // --------------------------------------------------------------------------
  // Store data check
  // --------------------------------------------------------------------------
  // A store is taken into the request register in the cycle before it is
  // first offered, and its entry passed the check in that cycle.
  a_st_offer_checked :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !$past(
      rst_n
  ) || !chk_new_store || chk_entry_ok_q[chk_st_head_index]);

  a_st_wdata_source :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_st_offered || chk_word_sourced == '1);

  // An error comes at a drop or while a store is offered, once for that store.
  a_st_error_store :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !rf_st_error || (rf_st_accept && !chk_st_offered) ||
      (chk_st_offered && !chk_error_seen_q));

  a_st_error :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      rf_st_error == chk_st_error_expect);

`ifndef RDQ_FAULT_RUN
  // --------------------------------------------------------------------------
  // Parity of a fault-free run
  // --------------------------------------------------------------------------
  // Injected faults fire these, so fault runs leave them out.
  a_st_commit_par :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !iss_st_commit || iss_st_par == chk_parity(iss_st_data));

  a_st_no_error :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) !rf_st_error);

  a_st_copies :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !chk_st_offered || (req_wdata == (chk_st_data[chk_st_head_index] & chk_mask(
      chk_st_size[chk_st_head_index]
  )) && req_wpar == (chk_st_par[chk_st_head_index] & chk_head_words) &&
      chk_sq_copy == req_wdata && chk_sq_copy_par == req_wpar));

  a_ld_wb_par :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen)
      !ldq_wb_valid || (ldq_wb_par == chk_wb_par_q && ldq_wb_par == chk_parity(ldq_wb_data)));
`endif

  // --------------------------------------------------------------------------
  // Register array
  // --------------------------------------------------------------------------
  // Each port gives the value and parity held in the register it names. The
  // issue unit drives unknown addresses until its first operation, and those
  // reads are not judged.
  logic [CHK_READS-1:0] chk_read_ok;

  always_comb begin
    for (int port = 0; port < CHK_READS; port++) begin
      chk_read_ok[port] = $isunknown(rf_raddr[port*RDQ_REG_W+:RDQ_REG_W]) ||
          rf_rdata[port*RDQ_DATA_W+:RDQ_DATA_W] ==
          rf_array[rf_raddr[port*RDQ_REG_W+:RDQ_REG_W]*RDQ_DATA_W+:RDQ_DATA_W] &&
          rf_rpar[port*RDQ_PAR_W+:RDQ_PAR_W] ==
          rf_par_array[rf_raddr[port*RDQ_REG_W+:RDQ_REG_W]*RDQ_PAR_W+:RDQ_PAR_W];
    end
  end

  a_rf_read :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) chk_read_ok == '1);

`ifndef RDQ_FAULT_RUN
  // Reference registers
  // Value and parity as written, port 0 winning a clash, cleared by reset.
  // Injected faults fire the comparison, so fault runs leave it out.
  logic [RDQ_DATA_W-1:0] chk_value[RDQ_NREG];
  logic [RDQ_PAR_W-1:0] chk_par[RDQ_NREG];
  logic [RDQ_NREG-1:0] chk_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < RDQ_NREG; index++) begin
        chk_value[index] <= '0;
        chk_par[index]   <= '0;
      end
    end else begin
      if (rf_wen1) begin
        chk_value[rf_waddr1] <= rf_wdata1;
        chk_par[rf_waddr1]   <= rf_wpar1;
      end
      if (rf_wen0) begin
        chk_value[rf_waddr0] <= rf_wdata0;
        chk_par[rf_waddr0]   <= rf_wpar0;
      end
    end
  end

  always_comb begin
    for (int index = 0; index < RDQ_NREG; index++) begin
      chk_match[index] = rf_array[index*RDQ_DATA_W+:RDQ_DATA_W] == chk_value[index] &&
          rf_par_array[index*RDQ_PAR_W+:RDQ_PAR_W] == chk_par[index];
    end
  end

  a_rf_contents :
  assert property (@(posedge clk) disable iff (!rst_n || !chk_reset_seen) chk_match == '1);
`endif

endmodule

bind rdq_rf rdq_rf_chk u_rf_chk (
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
    .iss_st_par     (iss_st_par),
    .iss_flush      (iss_flush),
    .rf_lq_full     (rf_lq_full),
    .rf_sq_full     (rf_sq_full),
    .ldq_wb_valid   (ldq_wb_valid),
    .ldq_wb_index   (ldq_wb_index),
    .ldq_wb_data    (ldq_wb_data),
    .ldq_wb_par     (ldq_wb_par),
    .rf_st_accept   (rf_st_accept),
    .rf_st_error    (rf_st_error),
    .mreq_valid     (mreq_valid),
    .mreq_ready     (mreq_ready),
    .mreq_write     (mreq_write),
    .mreq_size      (mreq_size),
    .mreq_addr      (mreq_addr),
    .mreq_tag       (mreq_tag),
    .mreq_wdata     (mreq_wdata),
    .mrsp_valid     (mrsp_valid),
    .mrsp_data      (mrsp_data),
    .mrsp_tag       (mrsp_tag),
    .req_wdata      (u_mem.mreq_wdata),
    .req_wpar       (u_mem.mreq_wpar),
    .sq_data_all    (u_mem.u_sq.sq_data_all),
    .sq_par_all     (u_mem.u_sq.sq_par_all),
    .lq_alloc_onehot(u_mem.u_lq.lq_free_first),
    .rf_raddr       ({rf_raddr2, rf_raddr1, rf_raddr0}),
    .rf_rdata       ({rf_rdata2, rf_rdata1, rf_rdata0}),
    .rf_rpar        ({rf_rpar2, rf_rpar1, rf_rpar0}),
    .rf_wen0        (rf_wen0),
    .rf_waddr0      (rf_waddr0),
    .rf_wdata0      (rf_wdata0),
    .rf_wpar0       (rf_wpar0),
    .rf_wen1        (rf_wen1),
    .rf_waddr1      (rf_waddr1),
    .rf_wdata1      (rf_wdata1),
    .rf_wpar1       (rf_wpar1),
    .rf_array       (rf_array),
    .rf_par_array   (rf_par_array)
);
