// ============================================================================
// rdq_rf.v : register file, 32x128 flops, 3 read, 2 write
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
    rf_wen0,
    rf_waddr0,
    rf_wdata0,
    rf_wen1,
    rf_waddr1,
    rf_wdata1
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

  // Commit write port
  input wire rf_wen0;
  input wire [RDQ_REG_W-1:0] rf_waddr0;
  input wire [RDQ_DATA_W-1:0] rf_wdata0;

  // Divide engine write port
  input wire rf_wen1;
  input wire [RDQ_REG_W-1:0] rf_waddr1;
  input wire [RDQ_DATA_W-1:0] rf_wdata1;

  // --------------------------------------------------------------------------
  // Register array
  // --------------------------------------------------------------------------
  // Each register is its own flop group, so synthesis never infers a memory.
  wire [RDQ_NREG*RDQ_DATA_W-1:0] rf_array;

  genvar reg_index;
  generate
    for (reg_index = 0; reg_index < RDQ_NREG; reg_index = reg_index + 1) begin : gen_reg
      reg  [RDQ_DATA_W-1:0] value_q;
      wire                  hit0 = rf_wen0 && (rf_waddr0 == reg_index);
      wire                  hit1 = rf_wen1 && (rf_waddr1 == reg_index);

      // Commit port wins over the divide port
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          value_q <= {RDQ_DATA_W{1'b0}};
        end else if (hit0) begin
          value_q <= rf_wdata0;
        end else if (hit1) begin
          value_q <= rf_wdata1;
        end
      end

      assign rf_array[reg_index*RDQ_DATA_W+:RDQ_DATA_W] = value_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------
  assign rf_rdata0 = rf_array[rf_raddr0*RDQ_DATA_W+:RDQ_DATA_W];
  assign rf_rdata1 = rf_array[rf_raddr1*RDQ_DATA_W+:RDQ_DATA_W];
  assign rf_rdata2 = rf_array[rf_raddr2*RDQ_DATA_W+:RDQ_DATA_W];

endmodule
