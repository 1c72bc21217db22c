// ============================================================================
// rdq_rf.v : register file and memory queues
// ============================================================================

module rdq_rf (
    clk,
    rst_n,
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
    mreq_wdata,
    mrsp_valid,
    mrsp_tag,
    mrsp_data,
    mrsp_error
);

  `include "rdq_defs.vh"

  input wire clk;
  input wire rst_n;

  // Read ports
  input wire [RDQ_REG_W-1:0] rf_raddr0;
  input wire [RDQ_REG_W-1:0] rf_raddr1;
  input wire [RDQ_REG_W-1:0] rf_raddr2;
  output wire [RDQ_DATA_W-1:0] rf_rdata0;
  output wire [RDQ_DATA_W-1:0] rf_rdata1;
  output wire [RDQ_DATA_W-1:0] rf_rdata2;
  output wire [RDQ_PAR_W-1:0] rf_rpar0;
  output wire [RDQ_PAR_W-1:0] rf_rpar1;
  output wire [RDQ_PAR_W-1:0] rf_rpar2;

  // Commit write port
  input wire rf_wen0;
  input wire [RDQ_REG_W-1:0] rf_waddr0;
  input wire [RDQ_DATA_W-1:0] rf_wdata0;
  input wire [RDQ_PAR_W-1:0] rf_wpar0;

  // Divide engine write port
  input wire rf_wen1;
  input wire [RDQ_REG_W-1:0] rf_waddr1;
  input wire [RDQ_DATA_W-1:0] rf_wdata1;
  input wire [RDQ_PAR_W-1:0] rf_wpar1;

  // Load and store issue, commit and trap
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

  // L1 port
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
  // Register array
  // --------------------------------------------------------------------------
  // Each register is its own flop group, so synthesis never infers a memory.
  // Parity is kept as written and never formed again from the value.
  wire [RDQ_NREG*RDQ_DATA_W-1:0] rf_array;
  wire [ RDQ_NREG*RDQ_PAR_W-1:0] rf_par_array;

  genvar reg_index;
  generate
    for (reg_index = 0; reg_index < RDQ_NREG; reg_index = reg_index + 1) begin : gen_reg
      reg  [RDQ_DATA_W-1:0] value_q;
      reg  [ RDQ_PAR_W-1:0] par_q;
      wire                  hit0 = rf_wen0 && (rf_waddr0 == reg_index);
      wire                  hit1 = rf_wen1 && (rf_waddr1 == reg_index);

      // Commit port wins over the divide port
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= {RDQ_DATA_W{1'b0}};
          par_q   <= {RDQ_PAR_W{1'b0}};
        end else if (hit0) begin
          value_q <= rf_wdata0;
          par_q   <= rf_wpar0;
        end else if (hit1) begin
          value_q <= rf_wdata1;
          par_q   <= rf_wpar1;
        end
      end

      assign rf_array[reg_index*RDQ_DATA_W+:RDQ_DATA_W]   = value_q;
      assign rf_par_array[reg_index*RDQ_PAR_W+:RDQ_PAR_W] = par_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------
  assign rf_rdata0 = rf_array[rf_raddr0*RDQ_DATA_W+:RDQ_DATA_W];
  assign rf_rdata1 = rf_array[rf_raddr1*RDQ_DATA_W+:RDQ_DATA_W];
  assign rf_rdata2 = rf_array[rf_raddr2*RDQ_DATA_W+:RDQ_DATA_W];
  assign rf_rpar0  = rf_par_array[rf_raddr0*RDQ_PAR_W+:RDQ_PAR_W];
  assign rf_rpar1  = rf_par_array[rf_raddr1*RDQ_PAR_W+:RDQ_PAR_W];
  assign rf_rpar2  = rf_par_array[rf_raddr2*RDQ_PAR_W+:RDQ_PAR_W];

  // --------------------------------------------------------------------------
  // Memory queues
  // --------------------------------------------------------------------------
  rdq_rf_mem u_mem (
      .clk           (clk),
      .rst_n         (rst_n),
      .iss_ld_alloc  (iss_ld_alloc),
      .iss_ld_index  (iss_ld_index),
      .iss_ld_addr   (iss_ld_addr),
      .iss_ld_size   (iss_ld_size),
      .iss_st_alloc  (iss_st_alloc),
      .iss_st_addr   (iss_st_addr),
      .iss_st_size   (iss_st_size),
      .iss_st_commit (iss_st_commit),
      .iss_st_data   (iss_st_data),
      .iss_st_par    (iss_st_par),
      .iss_flush     (iss_flush),
      .rf_lq_full    (rf_lq_full),
      .rf_sq_full    (rf_sq_full),
      .ldq_wb_valid  (ldq_wb_valid),
      .ldq_wb_index  (ldq_wb_index),
      .ldq_wb_data   (ldq_wb_data),
      .ldq_wb_par    (ldq_wb_par),
      .ldq_wb_error  (ldq_wb_error),
      .rf_st_accept  (rf_st_accept),
      .rf_st_error   (rf_st_error),
      .mreq_valid    (mreq_valid),
      .mreq_ready    (mreq_ready),
      .mreq_write    (mreq_write),
      .mreq_size     (mreq_size),
      .mreq_addr     (mreq_addr),
      .mreq_tag      (mreq_tag),
      .mreq_wdata_out(mreq_wdata),
      .mrsp_valid    (mrsp_valid),
      .mrsp_tag      (mrsp_tag),
      .mrsp_data     (mrsp_data),
      .mrsp_error    (mrsp_error)
  );

endmodule
