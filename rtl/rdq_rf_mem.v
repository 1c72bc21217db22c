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
    iss_flush,
    rf_lq_full,
    rf_sq_full,
    ldq_wb_valid,
    ldq_wb_index,
    ldq_wb_data,
    ldq_wb_error,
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
  input wire iss_flush;
  output wire rf_lq_full;
  output wire rf_sq_full;

  // Load return and store acceptance
  output wire ldq_wb_valid;
  output wire [RDQ_CB_IDX_W-1:0] ldq_wb_index;
  output wire [RDQ_DATA_W-1:0] ldq_wb_data;
  output wire ldq_wb_error;
  output wire rf_st_accept;

  // L1 request port
  output reg mreq_valid;
  input wire mreq_ready;
  output reg mreq_write;
  output reg [RDQ_MSIZE_W-1:0] mreq_size;
  output reg [RDQ_ADDR_W-1:0] mreq_addr;
  output reg [RDQ_MTAG_W-1:0] mreq_tag;
  output reg [RDQ_DATA_W-1:0] mreq_wdata;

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
  wire                    lq_req_valid;
  wire [  RDQ_MTAG_W-1:0] lq_req_tag;
  wire [  RDQ_ADDR_W-1:0] lq_req_addr;
  wire [ RDQ_MSIZE_W-1:0] lq_req_size;
  wire [RDQ_SQ_DEPTH-1:0] sq_overlap;
  wire [RDQ_SQ_DEPTH-1:0] sq_leave;

  wire                    mreq_accept = mreq_valid && mreq_ready;
  wire                    mreq_open = !mreq_valid || mreq_ready;
  wire                    mreq_load_accept = mreq_accept && !mreq_write;

  // Committed stores go ahead of loads
  wire                    mreq_take_store = mreq_open && sq_send_valid;
  wire                    mreq_take_load = mreq_open && !sq_send_valid && lq_req_valid;

  assign rf_st_accept = mreq_accept && mreq_write;

  // --------------------------------------------------------------------------
  // Request register
  // --------------------------------------------------------------------------
  // Every request field is a flop and changes only when the port is open.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mreq_valid <= 1'b0;
      mreq_write <= 1'b0;
      mreq_size  <= RDQ_MSIZE_4;
      mreq_tag   <= {RDQ_MTAG_W{1'b0}};
    end else if (mreq_open) begin
      mreq_valid <= sq_send_valid || lq_req_valid;
      if (sq_send_valid) begin
        mreq_write <= 1'b1;
        mreq_size  <= sq_send_size;
        mreq_tag   <= {RDQ_MTAG_W{1'b0}};
      end else if (lq_req_valid) begin
        mreq_write <= 1'b0;
        mreq_size  <= lq_req_size;
        mreq_tag   <= lq_req_tag;
      end
    end
  end

  always @(posedge clk) begin
    if (mreq_open) begin
      if (sq_send_valid) begin
        mreq_addr  <= sq_send_addr;
        mreq_wdata <= sq_send_data;
      end else if (lq_req_valid) begin
        mreq_addr  <= lq_req_addr;
        mreq_wdata <= {RDQ_DATA_W{1'b0}};
      end
    end
  end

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
      .ldq_wb_error (ldq_wb_error)
  );

endmodule
