// ============================================================================
// rdq_rf_mem.v : load and store queues and the L1 request port
// ============================================================================

module rdq_rf_mem (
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
    ldq_wb_error,
    rf_st_accept,
    rf_st_error,
    mreq_valid,
    mreq_ready,
    mreq_write,
    mreq_size,
    mreq_addr,
    mreq_tag,
    mreq_wdata_out,
    mrsp_valid,
    mrsp_tag,
    mrsp_data,
    mrsp_error
);

  `include "rdq_defs.vh"

  // Address bits below a word are 0 in every access
  localparam integer MEM_WORD_LO = 2;

  input wire clk;
  input wire rst_n;

  // Issue, commit and trap
  input wire iss_ld_alloc;
  input wire [RDQ_CB_IDX_W-1:0] iss_ld_index;
  input wire [RDQ_ADDR_W-1:0] iss_ld_addr;
  input wire [RDQ_MSIZE_W-1:0] iss_ld_size;
  input wire iss_st_alloc;
  input wire [RDQ_ADDR_W-1:0] iss_st_addr;
  input wire [RDQ_MSIZE_W-1:0] iss_st_size;
  input wire iss_st_commit;
  input wire [RDQ_DATA_W-1:0] iss_st_data;
  input wire [RDQ_PAR_W-1:0] iss_st_par;
  input wire iss_flush;
  output wire rf_lq_full;
  output wire rf_sq_full;

  // Load return and store acceptance
  output wire ldq_wb_valid;
  output wire [RDQ_CB_IDX_W-1:0] ldq_wb_index;
  output wire [RDQ_DATA_W-1:0] ldq_wb_data;
  output wire [RDQ_PAR_W-1:0] ldq_wb_par;
  output wire ldq_wb_error;
  output wire rf_st_accept;
  output wire rf_st_error;

  // L1 request port
  output reg mreq_valid;
  input wire mreq_ready;
  output reg mreq_write;
  output reg [RDQ_MSIZE_W-1:0] mreq_size;
  output reg [RDQ_ADDR_W-1:0] mreq_addr;
  output reg [RDQ_MTAG_W-1:0] mreq_tag;
  output wire [RDQ_DATA_W-1:0] mreq_wdata_out;

  // L1 response port
  input wire mrsp_valid;
  input wire [RDQ_MTAG_W-1:0] mrsp_tag;
  input wire [RDQ_DATA_W-1:0] mrsp_data;
  input wire mrsp_error;

  // --------------------------------------------------------------------------
  // Port handshake
  // --------------------------------------------------------------------------
  wire                    sq_send_valid;
  wire [  RDQ_ADDR_W-1:0] sq_send_addr;
  wire [ RDQ_MSIZE_W-1:0] sq_send_size;
  wire [  RDQ_DATA_W-1:0] sq_send_data;
  wire [   RDQ_PAR_W-1:0] sq_send_par;
  wire                    sq_send_bad;
  wire                    sq_drop;
  wire [  RDQ_DATA_W-1:0] sq_head_data;
  wire [   RDQ_PAR_W-1:0] sq_head_bad;
  wire                    lq_req_valid;
  wire [  RDQ_MTAG_W-1:0] lq_req_tag;
  wire [  RDQ_ADDR_W-1:0] lq_req_addr;
  wire [ RDQ_MSIZE_W-1:0] lq_req_size;
  wire [RDQ_SQ_DEPTH-1:0] sq_overlap;
  wire [RDQ_SQ_DEPTH-1:0] sq_leave;

  wire                    mreq_accept = mreq_valid && mreq_ready;
  wire                    mreq_open = !mreq_valid || mreq_ready;
  wire                    mreq_load_accept = mreq_accept && !mreq_write;
  wire                    mreq_store_accept = mreq_accept && mreq_write;

  // Committed stores go ahead of loads. A store that fails its data check
  // is never taken, and loads wait behind it until it is dropped.
  wire                    sq_offer = sq_send_valid && !sq_send_bad;
  wire                    mreq_take_store = mreq_open && sq_offer;
  wire                    mreq_take_load = mreq_open && !sq_send_valid && lq_req_valid;

  // --------------------------------------------------------------------------
  // Request register
  // --------------------------------------------------------------------------
  // Every request field is a flop and changes only when the port is open.
  reg  [  RDQ_DATA_W-1:0] mreq_wdata;
  reg  [   RDQ_PAR_W-1:0] mreq_wpar;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mreq_valid <= 1'b0;
      mreq_write <= 1'b0;
      mreq_size  <= RDQ_MSIZE_4;
      mreq_tag   <= {RDQ_MTAG_W{1'b0}};
    end else if (mreq_open) begin
      mreq_valid <= mreq_take_store || mreq_take_load;
      if (mreq_take_store || mreq_take_load) begin
        mreq_write <= mreq_take_store;
        mreq_size  <= mreq_take_store ? sq_send_size : lq_req_size;
        mreq_tag   <= mreq_take_store ? {RDQ_MTAG_W{1'b0}} : lq_req_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (mreq_take_store || mreq_take_load) begin
      mreq_addr  <= mreq_take_store ? sq_send_addr : lq_req_addr;
      mreq_wdata <= mreq_take_store ? sq_send_data : {RDQ_DATA_W{1'b0}};
      mreq_wpar  <= mreq_take_store ? sq_send_par : {RDQ_PAR_W{1'b0}};
    end
  end

  // --------------------------------------------------------------------------
  // Write data select
  // --------------------------------------------------------------------------
  // An offered store cannot be withdrawn, so its data is held twice, in the
  // request register and in its store queue entry. Each word is driven from
  // the request register unless only the store queue copy has good parity.
  // The select is formed from flops alone and is idle for loads.
  wire                     mreq_store_offered = mreq_valid && mreq_write;
  reg     [ RDQ_PAR_W-1:0] mreq_word_swap;
  reg     [ RDQ_PAR_W-1:0] mreq_word_lost;
  reg     [RDQ_DATA_W-1:0] mreq_wdata_pick;
  integer                  word;

  always @* begin
    for (word = 0; word < RDQ_PAR_W; word = word + 1) begin
      mreq_word_swap[word] = mreq_store_offered &&
          (^{mreq_wdata[word*RDQ_WORD_W+:RDQ_WORD_W], mreq_wpar[word]}) &&
          !sq_head_bad[word];
      mreq_word_lost[word] = mreq_store_offered &&
          (^{mreq_wdata[word*RDQ_WORD_W+:RDQ_WORD_W], mreq_wpar[word]}) &&
          sq_head_bad[word];
      mreq_wdata_pick[word*RDQ_WORD_W+:RDQ_WORD_W] = mreq_word_swap[word] ?
          sq_head_data[word*RDQ_WORD_W+:RDQ_WORD_W] : mreq_wdata[word*RDQ_WORD_W+:RDQ_WORD_W];
    end
  end

  assign mreq_wdata_out = mreq_wdata_pick;

  // --------------------------------------------------------------------------
  // Store leave and error
  // --------------------------------------------------------------------------
  // A store leaves when the L1 accepts it or when it is dropped, never both in
  // one cycle, because a store is dropped only when none is offered.
  assign rf_st_accept   = mreq_store_accept || sq_drop;

  // A word lost in both copies is reported in the first cycle it is seen
  // while offered, not at acceptance, because mreq_ready arrives too late
  // to reach iss_flush through the issue unit in the same cycle.
  reg  mreq_lost_seen_q;
  wire mreq_lost_first = (|mreq_word_lost) && !mreq_lost_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mreq_lost_seen_q <= 1'b0;
    end else begin
      mreq_lost_seen_q <= (mreq_lost_seen_q || mreq_lost_first) &&
          mreq_store_offered && !mreq_store_accept;
    end
  end

  assign rf_st_error = sq_drop || mreq_lost_first;

  // --------------------------------------------------------------------------
  // Store queue
  // --------------------------------------------------------------------------
  rdq_rf_sq u_sq (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_st_alloc (iss_st_alloc),
      .iss_st_addr  (iss_st_addr),
      .iss_st_size  (iss_st_size),
      .iss_st_commit(iss_st_commit),
      .iss_st_data  (iss_st_data),
      .iss_st_par   (iss_st_par),
      .iss_flush    (iss_flush),
      .rf_sq_full   (rf_sq_full),
      .sq_probe_addr(iss_ld_addr[RDQ_ADDR_W-1:MEM_WORD_LO]),
      .sq_probe_size(iss_ld_size),
      .sq_overlap   (sq_overlap),
      .sq_leave     (sq_leave),
      .sq_send_valid(sq_send_valid),
      .sq_send_addr (sq_send_addr),
      .sq_send_size (sq_send_size),
      .sq_send_data (sq_send_data),
      .sq_send_par  (sq_send_par),
      .sq_send_bad  (sq_send_bad),
      .sq_drop      (sq_drop),
      .sq_head_data (sq_head_data),
      .sq_head_bad  (sq_head_bad),
      .sq_take      (mreq_take_store),
      .sq_accept    (rf_st_accept)
  );

  // --------------------------------------------------------------------------
  // Load queue
  // --------------------------------------------------------------------------
  rdq_rf_lq u_lq (
      .clk          (clk),
      .rst_n        (rst_n),
      .iss_ld_alloc (iss_ld_alloc),
      .iss_ld_index (iss_ld_index),
      .iss_ld_addr  (iss_ld_addr),
      .iss_ld_size  (iss_ld_size),
      .iss_flush    (iss_flush),
      .rf_lq_full   (rf_lq_full),
      .lq_overlap   (sq_overlap),
      .lq_leave     (sq_leave),
      .lq_req_valid (lq_req_valid),
      .lq_req_tag   (lq_req_tag),
      .lq_req_addr  (lq_req_addr),
      .lq_req_size  (lq_req_size),
      .lq_take      (mreq_take_load),
      .lq_accept    (mreq_load_accept),
      .lq_accept_tag(mreq_tag),
      .mrsp_valid   (mrsp_valid),
      .mrsp_tag     (mrsp_tag),
      .mrsp_data    (mrsp_data),
      .mrsp_error   (mrsp_error),
      .ldq_wb_valid (ldq_wb_valid),
      .ldq_wb_index (ldq_wb_index),
      .ldq_wb_data  (ldq_wb_data),
      .ldq_wb_par   (ldq_wb_par),
      .ldq_wb_error (ldq_wb_error)
  );

endmodule
