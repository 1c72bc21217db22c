// ============================================================================
// rdq_iss_slot.v : engine E4 slot reservation and busy state
// ============================================================================

module rdq_iss_slot (
    clk,
    rst_n,
    slot_flush,
    slot_keep_div,
    slot_reserve,
    slot_bmul,
    slot_dmul,
    slot_div,
    slot_xcv,
    slot_k,
    slot_opcode,
    slot_format,
    slot_rm,
    slot_index,
    slot_pipe_busy,
    slot_engine_busy,
    slot_bmul_busy,
    slot_dmul_busy,
    slot_div_busy,
    slot_inject,
    slot_inject_div,
    slot_inject_opcode,
    slot_inject_format,
    slot_inject_rm,
    slot_inject_index
);

  `include "rdq_defs.vh"

  localparam integer SLOT_K_W = 6;
  localparam integer SLOT_DIV_W = 7;
  localparam integer SLOT_RECORDS = 4;

  // A pipeline operation in IS reaches E4 four cycles later.
  localparam [SLOT_K_W-1:0] SLOT_PIPE_E4 = 6'd4;

  // Records, two for the binary multiplier because its results overlap
  localparam integer SLOT_BMUL0 = 0;
  localparam integer SLOT_BMUL1 = 1;
  localparam integer SLOT_DMUL = 2;
  localparam integer SLOT_DIV = 3;

  localparam [SLOT_K_W-1:0] SLOT_BMUL_GAP = RDQ_II_BMUL[SLOT_K_W-1:0] - 6'd1;
  localparam [SLOT_DIV_W-1:0] SLOT_DIV_TAIL = 7'd3;

  input wire clk;
  input wire rst_n;
  input wire slot_flush;
  input wire slot_keep_div;

  // Engine operation leaving IS
  input wire slot_reserve;
  input wire slot_bmul;
  input wire slot_dmul;
  input wire slot_div;
  input wire slot_xcv;
  input wire [SLOT_K_W-1:0] slot_k;
  input wire [RDQ_OPC_W-1:0] slot_opcode;
  input wire [RDQ_FMT_W-1:0] slot_format;
  input wire [RDQ_RM_W-1:0] slot_rm;
  input wire [RDQ_CB_IDX_W-1:0] slot_index;

  // Issue queries
  output wire slot_pipe_busy;
  output wire slot_engine_busy;
  output wire slot_bmul_busy;
  output wire slot_dmul_busy;
  output wire slot_div_busy;

  // Record that enters E4 in the next cycle
  output wire slot_inject;
  output wire slot_inject_div;
  output reg [RDQ_OPC_W-1:0] slot_inject_opcode;
  output reg [RDQ_FMT_W-1:0] slot_inject_format;
  output reg [RDQ_RM_W-1:0] slot_inject_rm;
  output reg [RDQ_CB_IDX_W-1:0] slot_inject_index;

  // --------------------------------------------------------------------------
  // Record choice
  // --------------------------------------------------------------------------
  wire [SLOT_RECORDS-1:0] slot_valid;
  wire [SLOT_RECORDS-1:0] slot_load;

  assign slot_load[SLOT_BMUL0] = slot_reserve && slot_bmul && !slot_valid[SLOT_BMUL0];
  assign slot_load[SLOT_BMUL1] = slot_reserve && slot_bmul && slot_valid[SLOT_BMUL0];
  assign slot_load[SLOT_DMUL]  = slot_reserve && slot_dmul;
  assign slot_load[SLOT_DIV]   = slot_reserve && slot_div;

  // --------------------------------------------------------------------------
  // Records
  // --------------------------------------------------------------------------
  // A record counts down to its E4 cycle, where count is 0. A trap clears
  // the live bit, which stops the injection, but the record keeps counting,
  // so that its slot and its engine stay taken until the cancelled
  // operation would have arrived.
  wire [SLOT_RECORDS-1:0] slot_pipe_hit;
  wire [SLOT_RECORDS-1:0] slot_engine_hit;
  wire [SLOT_RECORDS-1:0] slot_inject_hit;
  wire [SLOT_RECORDS-1:0] slot_counting;

  wire [SLOT_RECORDS*RDQ_OPC_W-1:0] slot_opcode_all;
  wire [SLOT_RECORDS*RDQ_FMT_W-1:0] slot_format_all;
  wire [SLOT_RECORDS*RDQ_RM_W-1:0] slot_rm_all;
  wire [SLOT_RECORDS*RDQ_CB_IDX_W-1:0] slot_index_all;

  genvar record;
  generate
    for (record = 0; record < SLOT_RECORDS; record = record + 1) begin : gen_record
      reg                     valid_q;
      reg                     live_q;
      reg  [    SLOT_K_W-1:0] count_q;
      reg  [   RDQ_OPC_W-1:0] opcode_q;
      reg  [   RDQ_FMT_W-1:0] format_q;
      reg  [    RDQ_RM_W-1:0] rm_q;
      reg  [RDQ_CB_IDX_W-1:0] index_q;

      wire                    keep = (record == SLOT_DIV) && slot_keep_div;
      wire                    last = (count_q == {SLOT_K_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          live_q  <= 1'b0;
          count_q <= {SLOT_K_W{1'b0}};
        end else if (slot_load[record]) begin
          valid_q <= 1'b1;
          live_q  <= 1'b1;
          count_q <= slot_k - 1'b1;
        end else if (valid_q) begin
          valid_q <= !last;
          live_q  <= live_q && !last && (!slot_flush || keep);
          count_q <= count_q - 1'b1;
        end
      end

      always @(posedge clk) begin
        if (slot_load[record]) begin
          opcode_q <= slot_opcode;
          format_q <= slot_format;
          rm_q     <= slot_rm;
          index_q  <= slot_index;
        end
      end

      assign slot_valid[record] = valid_q;
      assign slot_counting[record] = valid_q && !last;
      assign slot_pipe_hit[record] = valid_q && (count_q == SLOT_PIPE_E4);
      assign slot_engine_hit[record] = valid_q && (count_q == slot_k);
      assign slot_inject_hit[record]  = valid_q && live_q && (!slot_flush || keep) &&
          (count_q == {{(SLOT_K_W - 1) {1'b0}}, 1'b1});

      assign slot_opcode_all[record*RDQ_OPC_W+:RDQ_OPC_W] = opcode_q;
      assign slot_format_all[record*RDQ_FMT_W+:RDQ_FMT_W] = format_q;
      assign slot_rm_all[record*RDQ_RM_W+:RDQ_RM_W] = rm_q;
      assign slot_index_all[record*RDQ_CB_IDX_W+:RDQ_CB_IDX_W] = index_q;
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Injection into E4
  // --------------------------------------------------------------------------
  // At most one record is one cycle from E4, because issue never reserves a
  // taken cycle, so the fields are an OR of the selected records.
  integer select;

  always @(*) begin
    slot_inject_opcode = {RDQ_OPC_W{1'b0}};
    slot_inject_format = {RDQ_FMT_W{1'b0}};
    slot_inject_rm     = {RDQ_RM_W{1'b0}};
    slot_inject_index  = {RDQ_CB_IDX_W{1'b0}};
    for (select = 0; select < SLOT_RECORDS; select = select + 1) begin
      slot_inject_opcode = slot_inject_opcode |
          (slot_opcode_all[select*RDQ_OPC_W+:RDQ_OPC_W] & {RDQ_OPC_W{slot_inject_hit[select]}});
      slot_inject_format = slot_inject_format |
          (slot_format_all[select*RDQ_FMT_W+:RDQ_FMT_W] & {RDQ_FMT_W{slot_inject_hit[select]}});
      slot_inject_rm = slot_inject_rm |
          (slot_rm_all[select*RDQ_RM_W+:RDQ_RM_W] & {RDQ_RM_W{slot_inject_hit[select]}});
      slot_inject_index = slot_inject_index |
          (slot_index_all[select*RDQ_CB_IDX_W+:RDQ_CB_IDX_W] &
          {RDQ_CB_IDX_W{slot_inject_hit[select]}});
    end
  end

  assign slot_inject     = |slot_inject_hit;
  assign slot_inject_div = slot_inject_hit[SLOT_DIV];

  // --------------------------------------------------------------------------
  // Engine busy
  // --------------------------------------------------------------------------
  reg [  SLOT_K_W-1:0] slot_bmul_gap_q;
  reg [SLOT_DIV_W-1:0] slot_div_left_q;

  // A radix conversion holds the binary multiplier until its own E4 cycle,
  // in which the next multiplier operation can issue. The count runs on
  // through a trap, as the records do.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_bmul_gap_q <= {SLOT_K_W{1'b0}};
    end else if (slot_reserve && slot_bmul) begin
      slot_bmul_gap_q <= slot_xcv ? slot_k - 1'b1 : SLOT_BMUL_GAP;
    end else if (slot_bmul_gap_q != {SLOT_K_W{1'b0}}) begin
      slot_bmul_gap_q <= slot_bmul_gap_q - 1'b1;
    end
  end

  // The divide engine is held until its result is forwarded from E8.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_div_left_q <= {SLOT_DIV_W{1'b0}};
    end else if (slot_reserve && slot_div) begin
      slot_div_left_q <= {1'b0, slot_k} + SLOT_DIV_TAIL;
    end else if (slot_div_left_q != {SLOT_DIV_W{1'b0}}) begin
      slot_div_left_q <= slot_div_left_q - 1'b1;
    end
  end

  assign slot_pipe_busy   = |slot_pipe_hit;
  assign slot_engine_busy = |slot_engine_hit;
  assign slot_bmul_busy   = (slot_bmul_gap_q != {SLOT_K_W{1'b0}});
  assign slot_dmul_busy   = slot_counting[SLOT_DMUL];
  assign slot_div_busy    = (slot_div_left_q != {SLOT_DIV_W{1'b0}});

endmodule
