// ============================================================================
// rdq_rf_lq.v : load queue, 8 tagged entries, response return
// ============================================================================

module rdq_rf_lq (
    clk,
    rst_n,
    iss_ld_alloc,
    iss_ld_index,
    iss_ld_addr,
    iss_ld_size,
    iss_flush,
    rf_lq_full,
    lq_overlap,
    lq_leave,
    lq_req_valid,
    lq_req_tag,
    lq_req_addr,
    lq_req_size,
    lq_take,
    lq_accept,
    lq_accept_tag,
    mrsp_valid,
    mrsp_tag,
    mrsp_data,
    mrsp_error,
    ldq_wb_valid,
    ldq_wb_index,
    ldq_wb_data,
    ldq_wb_par,
    ldq_wb_error
);

  `include "rdq_defs.vh"

  input wire clk;
  input wire rst_n;

  // Issue
  input wire iss_ld_alloc;
  input wire [RDQ_CB_IDX_W-1:0] iss_ld_index;
  input wire [RDQ_ADDR_W-1:0] iss_ld_addr;
  input wire [RDQ_MSIZE_W-1:0] iss_ld_size;
  input wire iss_flush;
  output wire rf_lq_full;

  // Older overlapping stores, and stores leaving the store queue
  input wire [RDQ_SQ_DEPTH-1:0] lq_overlap;
  input wire [RDQ_SQ_DEPTH-1:0] lq_leave;

  // Request candidate
  output wire lq_req_valid;
  output reg [RDQ_MTAG_W-1:0] lq_req_tag;
  output reg [RDQ_ADDR_W-1:0] lq_req_addr;
  output reg [RDQ_MSIZE_W-1:0] lq_req_size;
  input wire lq_take;
  input wire lq_accept;
  input wire [RDQ_MTAG_W-1:0] lq_accept_tag;

  // Response port
  input wire mrsp_valid;
  input wire [RDQ_MTAG_W-1:0] mrsp_tag;
  input wire [RDQ_DATA_W-1:0] mrsp_data;
  input wire mrsp_error;

  // Completion buffer write
  output reg ldq_wb_valid;
  output reg [RDQ_CB_IDX_W-1:0] ldq_wb_index;
  output reg [RDQ_DATA_W-1:0] ldq_wb_data;
  output reg [RDQ_PAR_W-1:0] ldq_wb_par;
  output reg ldq_wb_error;

  // --------------------------------------------------------------------------
  // Free entry
  // --------------------------------------------------------------------------
  wire [RDQ_LQ_DEPTH-1:0] lq_busy;
  wire [RDQ_LQ_DEPTH-1:0] lq_free = ~lq_busy;
  wire [RDQ_LQ_DEPTH-1:0] lq_free_first = lq_free & (~lq_free + 1'b1);
  wire                    lq_alloc = iss_ld_alloc && !iss_flush;

  // Counted from the flops, so an entry freed in this cycle is taken next cycle
  assign rf_lq_full = &lq_busy;

  // --------------------------------------------------------------------------
  // Request arbitration
  // --------------------------------------------------------------------------
  // Round robin from the entry after the last one taken
  wire [RDQ_LQ_DEPTH-1:0] lq_ready;
  reg [RDQ_MTAG_W-1:0] lq_turn_q;

  wire [RDQ_LQ_DEPTH-1:0] lq_turn_mask = ~(({{(RDQ_LQ_DEPTH - 1) {1'b0}}, 1'b1} << lq_turn_q) -
      1'b1);
  wire [RDQ_LQ_DEPTH-1:0] lq_ready_late = lq_ready & lq_turn_mask;
  wire [RDQ_LQ_DEPTH-1:0] lq_pick_from = (|lq_ready_late) ? lq_ready_late : lq_ready;
  wire [RDQ_LQ_DEPTH-1:0] lq_grant = lq_pick_from & (~lq_pick_from + 1'b1);

  assign lq_req_valid = |lq_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lq_turn_q <= {RDQ_MTAG_W{1'b0}};
    end else if (lq_take) begin
      lq_turn_q <= lq_req_tag + 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------
  wire [RDQ_LQ_DEPTH-1:0] lq_disc;
  wire [RDQ_LQ_DEPTH-1:0] lq_due;
  wire [RDQ_LQ_DEPTH*RDQ_CB_IDX_W-1:0] lq_index_all;
  wire [RDQ_LQ_DEPTH*RDQ_ADDR_W-1:0] lq_addr_all;
  wire [RDQ_LQ_DEPTH*RDQ_MSIZE_W-1:0] lq_size_all;

  wire rsp_hit = mrsp_valid && lq_due[mrsp_tag];

  genvar entry;
  generate
    for (entry = 0; entry < RDQ_LQ_DEPTH; entry = entry + 1) begin : gen_entry
      reg                     busy_q;
      reg                     sent_q;
      reg                     due_q;
      reg                     disc_q;
      reg  [RDQ_SQ_DEPTH-1:0] wait_q;
      reg  [RDQ_CB_IDX_W-1:0] index_q;
      reg  [  RDQ_ADDR_W-1:0] addr_q;
      reg  [ RDQ_MSIZE_W-1:0] size_q;

      wire                    alloc_hit = lq_alloc && lq_free_first[entry];
      wire                    take_hit = lq_take && lq_grant[entry];
      wire                    accept_hit = lq_accept && (lq_accept_tag == entry);
      wire                    rsp_free = rsp_hit && (mrsp_tag == entry);

      // State. A load stays busy until its response, also after a discard.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q <= 1'b0;
          sent_q <= 1'b0;
          due_q  <= 1'b0;
          disc_q <= 1'b0;
        end else if (rsp_free) begin
          busy_q <= 1'b0;
          sent_q <= 1'b0;
          due_q  <= 1'b0;
          disc_q <= 1'b0;
        end else if (alloc_hit) begin
          busy_q <= 1'b1;
        end else begin
          if (take_hit) begin
            sent_q <= 1'b1;
          end
          if (accept_hit) begin
            due_q <= 1'b1;
          end

          // A trap drops a load not yet offered and discards one that is
          if (iss_flush && busy_q) begin
            if (sent_q || take_hit) begin
              disc_q <= 1'b1;
            end else begin
              busy_q <= 1'b0;
            end
          end
        end
      end

      // Older stores that still block the request
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q <= {RDQ_SQ_DEPTH{1'b0}};
        end else if (alloc_hit) begin
          wait_q <= lq_overlap;
        end else begin
          wait_q <= wait_q & ~lq_leave;
        end
      end

      always @(posedge clk) begin
        if (alloc_hit) begin
          index_q <= iss_ld_index;
          addr_q  <= iss_ld_addr;
          size_q  <= iss_ld_size;
        end
      end

      assign lq_busy[entry] = busy_q;
      assign lq_ready[entry] = busy_q && !sent_q && (wait_q == {RDQ_SQ_DEPTH{1'b0}});
      assign lq_disc[entry] = disc_q;
      assign lq_due[entry] = due_q;
      assign lq_index_all[entry*RDQ_CB_IDX_W+:RDQ_CB_IDX_W] = index_q;
      assign lq_addr_all[entry*RDQ_ADDR_W+:RDQ_ADDR_W] = addr_q;
      assign lq_size_all[entry*RDQ_MSIZE_W+:RDQ_MSIZE_W] = size_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Granted entry
  // --------------------------------------------------------------------------
  integer grant_bit;

  always @* begin
    lq_req_tag  = {RDQ_MTAG_W{1'b0}};
    lq_req_addr = {RDQ_ADDR_W{1'b0}};
    lq_req_size = {RDQ_MSIZE_W{1'b0}};
    for (grant_bit = 0; grant_bit < RDQ_LQ_DEPTH; grant_bit = grant_bit + 1) begin
      if (lq_grant[grant_bit]) begin
        lq_req_tag  = lq_req_tag | grant_bit[RDQ_MTAG_W-1:0];
        lq_req_addr = lq_req_addr | lq_addr_all[grant_bit*RDQ_ADDR_W+:RDQ_ADDR_W];
        lq_req_size = lq_req_size | lq_size_all[grant_bit*RDQ_MSIZE_W+:RDQ_MSIZE_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Response register
  // --------------------------------------------------------------------------
  // The tag is looked up as the response arrives, so the completion buffer
  // write and its forwarding start from flops.
  // Parity is formed here from the cleared bytes, so a word above the access
  // size is 0 with parity 0.
  wire [RDQ_MSIZE_W-1:0] rsp_size = lq_size_all[mrsp_tag*RDQ_MSIZE_W+:RDQ_MSIZE_W];
  reg [RDQ_PAR_W-1:0] rsp_words;
  reg [RDQ_DATA_W-1:0] rsp_mask;
  reg [RDQ_PAR_W-1:0] rsp_par;
  integer word;

  always @* begin
    case (rsp_size)
      RDQ_MSIZE_4: rsp_words = 4'b0001;
      RDQ_MSIZE_8: rsp_words = 4'b0011;
      default:     rsp_words = 4'b1111;
    endcase
    for (word = 0; word < RDQ_PAR_W; word = word + 1) begin
      rsp_mask[word*RDQ_WORD_W+:RDQ_WORD_W] = {RDQ_WORD_W{rsp_words[word]}};
      rsp_par[word] = rsp_words[word] && (^mrsp_data[word*RDQ_WORD_W+:RDQ_WORD_W]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldq_wb_valid <= 1'b0;
      ldq_wb_index <= {RDQ_CB_IDX_W{1'b0}};
      ldq_wb_error <= 1'b0;
    end else begin
      ldq_wb_valid <= rsp_hit && !lq_disc[mrsp_tag] && !iss_flush;
      if (rsp_hit) begin
        ldq_wb_index <= lq_index_all[mrsp_tag*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];
        ldq_wb_error <= mrsp_error;
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_hit) begin
      ldq_wb_data <= mrsp_data & rsp_mask;
      ldq_wb_par  <= rsp_par;
    end
  end

endmodule
