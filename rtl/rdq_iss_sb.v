// ============================================================================
// rdq_iss_sb.v : register scoreboard, pending bit and producer
// ============================================================================

module rdq_iss_sb (
    clk,
    rst_n,
    sb_set,
    sb_set_reg,
    sb_set_index,
    sb_clear,
    sb_clear_reg,
    sb_clear_head,
    sb_flush,
    sb_convert,
    sb_div_done,
    sb_restore,
    sb_restore_reg,
    sb_query_reg0,
    sb_query_reg1,
    sb_query_reg2,
    sb_pending0,
    sb_pending1,
    sb_pending2,
    sb_producer0,
    sb_producer1,
    sb_producer2,
    sb_div0,
    sb_div1,
    sb_div2
);

  `include "rdq_defs.vh"

  input wire clk;
  input wire rst_n;

  // Issue sets, commit clears
  input wire sb_set;
  input wire [RDQ_REG_W-1:0] sb_set_reg;
  input wire [RDQ_CB_IDX_W-1:0] sb_set_index;
  input wire sb_clear;
  input wire [RDQ_REG_W-1:0] sb_clear_reg;
  input wire [RDQ_CB_DEPTH-1:0] sb_clear_head;
  input wire sb_flush;

  // Early commit of a divide and its result
  input wire sb_convert;
  input wire sb_div_done;

  // Destination of an early-committed divide that still writes it
  input wire sb_restore;
  input wire [RDQ_REG_W-1:0] sb_restore_reg;

  // Operand queries
  input wire [RDQ_REG_W-1:0] sb_query_reg0;
  input wire [RDQ_REG_W-1:0] sb_query_reg1;
  input wire [RDQ_REG_W-1:0] sb_query_reg2;
  output wire sb_pending0;
  output wire sb_pending1;
  output wire sb_pending2;
  output wire [RDQ_CB_IDX_W-1:0] sb_producer0;
  output wire [RDQ_CB_IDX_W-1:0] sb_producer1;
  output wire [RDQ_CB_IDX_W-1:0] sb_producer2;
  output wire sb_div0;
  output wire sb_div1;
  output wire sb_div2;

  // --------------------------------------------------------------------------
  // Per-register state
  // --------------------------------------------------------------------------
  wire [RDQ_NREG-1:0] sb_pending;
  wire [RDQ_NREG-1:0] sb_div;
  wire [RDQ_NREG*RDQ_CB_IDX_W-1:0] sb_producers;

  genvar reg_index;
  generate
    for (reg_index = 0; reg_index < RDQ_NREG; reg_index = reg_index + 1) begin : gen_reg
      reg pending_q;
      reg div_q;
      reg [RDQ_CB_IDX_W-1:0] producer_q;

      wire set_hit = sb_set && (sb_set_reg == reg_index);
      // The head is one-hot, so the producer picks its own bit rather than
      // being compared with a binary head index.
      wire head_hit = sb_clear_head[producer_q] && pending_q && !div_q;
      wire clear_hit = sb_clear && (sb_clear_reg == reg_index) && head_hit;
      wire convert_hit = sb_convert && head_hit;
      wire div_hit = sb_div_done && div_q;
      wire restore_hit = sb_restore && (sb_restore_reg == reg_index);

      // A same-cycle issue to the register wins over the commit that clears
      // it. A register that waits for an early-committed divide stays
      // pending through a flush, because that divide still writes it. The
      // flush also hands the divide's destination back to the divide when
      // the younger writer that had taken it is discarded.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q  <= 1'b0;
          div_q      <= 1'b0;
          producer_q <= {RDQ_CB_IDX_W{1'b0}};
        end else if (set_hit && !sb_flush) begin
          pending_q  <= 1'b1;
          div_q      <= 1'b0;
          producer_q <= sb_set_index;
        end else if (div_hit || clear_hit) begin
          pending_q <= 1'b0;
          div_q     <= 1'b0;
        end else if (sb_flush) begin
          pending_q <= (pending_q && div_q) || restore_hit;
          div_q     <= div_q || restore_hit;
        end else if (convert_hit) begin
          div_q <= 1'b1;
        end
      end

      assign sb_pending[reg_index] = pending_q;
      assign sb_div[reg_index] = div_q;
      assign sb_producers[reg_index*RDQ_CB_IDX_W+:RDQ_CB_IDX_W] = producer_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Queries
  // --------------------------------------------------------------------------
  assign sb_pending0  = sb_pending[sb_query_reg0];
  assign sb_pending1  = sb_pending[sb_query_reg1];
  assign sb_pending2  = sb_pending[sb_query_reg2];
  assign sb_producer0 = sb_producers[sb_query_reg0*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];
  assign sb_producer1 = sb_producers[sb_query_reg1*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];
  assign sb_producer2 = sb_producers[sb_query_reg2*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];
  assign sb_div0      = sb_div[sb_query_reg0];
  assign sb_div1      = sb_div[sb_query_reg1];
  assign sb_div2      = sb_div[sb_query_reg2];

endmodule
