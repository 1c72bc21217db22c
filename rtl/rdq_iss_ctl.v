// ============================================================================
// rdq_iss_ctl.v : per-stage control line, E1 to E8
// ============================================================================

module rdq_iss_ctl (
    clk,
    rst_n,
    ctl_flush,
    ctl_keep_div,
    ctl_issue,
    ctl_engine,
    ctl_div,
    ctl_opcode,
    ctl_format,
    ctl_rm,
    ctl_index,
    ctl_arith,
    ctl_pass,
    ctl_inject,
    ctl_inject_div,
    ctl_inject_opcode,
    ctl_inject_format,
    ctl_inject_rm,
    ctl_inject_index,
    ctl_src0_e1,
    ctl_src1_e1,
    ctl_host_e1,
    ctl_par0_e1,
    ctl_host_par_e1,
    ctl_host_e2,
    ctl_chk_e6,
    ctl_valid_all,
    ctl_opcode_all,
    ctl_format_all,
    ctl_rm_all,
    ctl_index_e2,
    ctl_index_e8,
    ctl_chk_e8,
    ctl_arith_e8,
    ctl_pass_e8,
    ctl_div_e8,
    ctl_pass_data_e8,
    ctl_pass_par_e8
);

  `include "rdq_defs.vh"

  localparam integer CTL_STAGES = RDQ_LAT_PIPE;
  localparam integer CTL_HALF = RDQ_DATA_W / 2;
  localparam integer CTL_WORD = RDQ_DATA_W / 4;

  // Stage numbers, E1 in place 0
  localparam integer CTL_E2 = 1;
  localparam integer CTL_E3 = 2;
  localparam integer CTL_E4 = 3;
  localparam integer CTL_E6 = 5;

  // Checks that the engines report in E6
  localparam [RDQ_CHK_W-1:0] CTL_CHK_ENGINES = (9'd1 << RDQ_CHK_BMUL) | (9'd1 << RDQ_CHK_BFMA) |
      (9'd1 << RDQ_CHK_BCVT) | (9'd1 << RDQ_CHK_DMUL) | (9'd1 << RDQ_CHK_DFMA) |
      (9'd1 << RDQ_CHK_DDIV) | (9'd1 << RDQ_CHK_BDIV);

  input wire clk;
  input wire rst_n;
  input wire ctl_flush;
  input wire ctl_keep_div;

  // Operation leaving IS
  input wire ctl_issue;
  input wire ctl_engine;
  input wire ctl_div;
  input wire [RDQ_OPC_W-1:0] ctl_opcode;
  input wire [RDQ_FMT_W-1:0] ctl_format;
  input wire [RDQ_RM_W-1:0] ctl_rm;
  input wire [RDQ_CB_IDX_W-1:0] ctl_index;
  input wire ctl_arith;
  input wire ctl_pass;

  // Engine result that enters E4 in the next cycle
  input wire ctl_inject;
  input wire ctl_inject_div;
  input wire [RDQ_OPC_W-1:0] ctl_inject_opcode;
  input wire [RDQ_FMT_W-1:0] ctl_inject_format;
  input wire [RDQ_RM_W-1:0] ctl_inject_rm;
  input wire [RDQ_CB_IDX_W-1:0] ctl_inject_index;

  // E1 input flops, for the pass-through result
  input wire [RDQ_DATA_W-1:0] ctl_src0_e1;
  input wire [RDQ_DATA_W-1:0] ctl_src1_e1;
  input wire [RDQ_HOST_W-1:0] ctl_host_e1;
  output reg [RDQ_HOST_W-1:0] ctl_host_e2;
  input wire [RDQ_PAR_W-1:0] ctl_par0_e1;
  input wire [1:0] ctl_host_par_e1;

  // Residue check results of the engines
  input wire [RDQ_CHK_W-1:0] ctl_chk_e6;

  // Stage N in bit or field N-1
  output wire [CTL_STAGES-1:0] ctl_valid_all;
  output wire [CTL_STAGES*RDQ_OPC_W-1:0] ctl_opcode_all;
  output wire [CTL_STAGES*RDQ_FMT_W-1:0] ctl_format_all;
  output wire [CTL_STAGES*RDQ_RM_W-1:0] ctl_rm_all;

  // E2 and E8
  output wire [RDQ_CB_IDX_W-1:0] ctl_index_e2;
  output wire [RDQ_CB_IDX_W-1:0] ctl_index_e8;
  output wire [RDQ_CHK_W-1:0] ctl_chk_e8;
  output wire ctl_arith_e8;
  output wire ctl_pass_e8;
  output wire ctl_div_e8;
  output wire [RDQ_DATA_W-1:0] ctl_pass_data_e8;
  output wire [RDQ_PAR_W-1:0] ctl_pass_par_e8;

  // --------------------------------------------------------------------------
  // Control shift register
  // --------------------------------------------------------------------------
  // An engine operation leaves the line after E2, and its result comes back
  // into E4 from its slot record. A flush keeps only the stages of a divide
  // that has committed early.
  reg [             CTL_STAGES-1:0] ctl_valid_q;
  reg [             CTL_STAGES-1:0] ctl_arith_q;
  reg [             CTL_STAGES-1:0] ctl_pass_q;
  reg [             CTL_STAGES-1:0] ctl_engine_q;
  reg [             CTL_STAGES-1:0] ctl_div_q;
  reg [   CTL_STAGES*RDQ_OPC_W-1:0] ctl_opcode_q;
  reg [   CTL_STAGES*RDQ_FMT_W-1:0] ctl_format_q;
  reg [    CTL_STAGES*RDQ_RM_W-1:0] ctl_rm_q;
  reg [CTL_STAGES*RDQ_CB_IDX_W-1:0] ctl_index_q;

  reg [             CTL_STAGES-1:0] ctl_valid_next;
  reg [             CTL_STAGES-1:0] ctl_arith_next;
  reg [             CTL_STAGES-1:0] ctl_pass_next;
  reg [             CTL_STAGES-1:0] ctl_engine_next;
  reg [             CTL_STAGES-1:0] ctl_div_next;
  reg [   CTL_STAGES*RDQ_OPC_W-1:0] ctl_opcode_next;
  reg [   CTL_STAGES*RDQ_FMT_W-1:0] ctl_format_next;
  reg [    CTL_STAGES*RDQ_RM_W-1:0] ctl_rm_next;
  reg [CTL_STAGES*RDQ_CB_IDX_W-1:0] ctl_index_next;

  // Shift by one stage
  always @(*) begin
    ctl_valid_next         = {ctl_valid_q[CTL_STAGES-2:0], ctl_issue};
    ctl_arith_next         = {ctl_arith_q[CTL_STAGES-2:0], ctl_arith};
    ctl_pass_next          = {ctl_pass_q[CTL_STAGES-2:0], ctl_pass};
    ctl_engine_next        = {ctl_engine_q[CTL_STAGES-2:0], ctl_engine};
    ctl_div_next           = {ctl_div_q[CTL_STAGES-2:0], ctl_div};
    ctl_opcode_next        = {ctl_opcode_q[(CTL_STAGES-1)*RDQ_OPC_W-1:0], ctl_opcode};
    ctl_format_next        = {ctl_format_q[(CTL_STAGES-1)*RDQ_FMT_W-1:0], ctl_format};
    ctl_rm_next            = {ctl_rm_q[(CTL_STAGES-1)*RDQ_RM_W-1:0], ctl_rm};
    ctl_index_next         = {ctl_index_q[(CTL_STAGES-1)*RDQ_CB_IDX_W-1:0], ctl_index};

    // Engine operations stop at E2
    ctl_valid_next[CTL_E3] = ctl_valid_q[CTL_E2] && !ctl_engine_q[CTL_E2];

    // Reserved engine result into E4
    if (ctl_inject) begin
      ctl_valid_next[CTL_E4]                            = 1'b1;
      ctl_arith_next[CTL_E4]                            = 1'b1;
      ctl_pass_next[CTL_E4]                             = 1'b0;
      ctl_engine_next[CTL_E4]                           = 1'b1;
      ctl_div_next[CTL_E4]                              = ctl_inject_div;
      ctl_opcode_next[CTL_E4*RDQ_OPC_W+:RDQ_OPC_W]      = ctl_inject_opcode;
      ctl_format_next[CTL_E4*RDQ_FMT_W+:RDQ_FMT_W]      = ctl_inject_format;
      ctl_rm_next[CTL_E4*RDQ_RM_W+:RDQ_RM_W]            = ctl_inject_rm;
      ctl_index_next[CTL_E4*RDQ_CB_IDX_W+:RDQ_CB_IDX_W] = ctl_inject_index;
    end

    // Flush
    if (ctl_flush) begin
      ctl_valid_next = ctl_valid_next & ctl_div_next & {CTL_STAGES{ctl_keep_div}} &
          {{(CTL_STAGES - CTL_E4) {1'b1}}, {CTL_E4{1'b0}}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_valid_q  <= {CTL_STAGES{1'b0}};
      ctl_arith_q  <= {CTL_STAGES{1'b0}};
      ctl_pass_q   <= {CTL_STAGES{1'b0}};
      ctl_engine_q <= {CTL_STAGES{1'b0}};
      ctl_div_q    <= {CTL_STAGES{1'b0}};
      ctl_opcode_q <= {(CTL_STAGES * RDQ_OPC_W) {1'b0}};
      ctl_format_q <= {(CTL_STAGES * RDQ_FMT_W) {1'b0}};
      ctl_rm_q     <= {(CTL_STAGES * RDQ_RM_W) {1'b0}};
      ctl_index_q  <= {(CTL_STAGES * RDQ_CB_IDX_W) {1'b0}};
    end else begin
      ctl_valid_q  <= ctl_valid_next;
      ctl_arith_q  <= ctl_arith_next;
      ctl_pass_q   <= ctl_pass_next;
      ctl_engine_q <= ctl_engine_next;
      ctl_div_q    <= ctl_div_next;
      ctl_opcode_q <= ctl_opcode_next;
      ctl_format_q <= ctl_format_next;
      ctl_rm_q     <= ctl_rm_next;
      ctl_index_q  <= ctl_index_next;
    end
  end

  assign ctl_valid_all  = ctl_valid_q;
  assign ctl_opcode_all = ctl_opcode_q;
  assign ctl_format_all = ctl_format_q;
  assign ctl_rm_all     = ctl_rm_q;
  assign ctl_index_e2   = ctl_index_q[CTL_E2*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];
  assign ctl_index_e8   = ctl_index_q[(CTL_STAGES-1)*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];
  assign ctl_arith_e8   = ctl_arith_q[CTL_STAGES-1];
  assign ctl_pass_e8    = ctl_pass_q[CTL_STAGES-1];
  assign ctl_div_e8     = ctl_div_q[CTL_STAGES-1];

  // Check results, E6 to E8
  reg [RDQ_CHK_W-1:0] ctl_chk_e7_q;
  reg [RDQ_CHK_W-1:0] ctl_chk_e8_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_chk_e7_q <= {RDQ_CHK_W{1'b0}};
      ctl_chk_e8_q <= {RDQ_CHK_W{1'b0}};
    end else begin
      ctl_chk_e7_q <= ctl_chk_e6 & CTL_CHK_ENGINES & {RDQ_CHK_W{ctl_valid_q[CTL_E6]}};
      ctl_chk_e8_q <= ctl_chk_e7_q;
    end
  end

  assign ctl_chk_e8 = ctl_chk_e8_q;

  // Host data for the engines
  always @(posedge clk) begin
    if (ctl_valid_q[0]) begin
      ctl_host_e2 <= ctl_host_e1;
    end
  end

  // --------------------------------------------------------------------------
  // Pass-through result
  // --------------------------------------------------------------------------
  // Formed in E1 from the operand and host flops, then carried to E8. For a
  // half move the operand is the destination register, read as source 0.
  wire [RDQ_OPC_W-1:0] ctl_opcode_e1 = ctl_opcode_q[RDQ_OPC_W-1:0];
  wire [RDQ_FMT_W-1:0] ctl_format_e1 = ctl_format_q[RDQ_FMT_W-1:0];
  reg [RDQ_DATA_W-1:0] ctl_pass_data_e1;

  // Sign operations, with the sign at bit 63 for decimal64
  wire ctl_narrow_e1 = (ctl_format_e1 == RDQ_FMT_D64);
  wire ctl_sign1_e1 = ctl_narrow_e1 ? ctl_src1_e1[CTL_HALF-1] : ctl_src1_e1[RDQ_DATA_W-1];
  reg ctl_sign_e1;
  reg [RDQ_DATA_W-1:0] ctl_sign_data_e1;

  always @(*) begin
    case (ctl_opcode_e1)
      RDQ_OP_NEG:
      ctl_sign_e1 = !(ctl_narrow_e1 ? ctl_src0_e1[CTL_HALF-1] : ctl_src0_e1[RDQ_DATA_W-1]);
      RDQ_OP_CPSGN: ctl_sign_e1 = ctl_sign1_e1;
      default: ctl_sign_e1 = 1'b0;
    endcase
    if (ctl_narrow_e1) begin
      ctl_sign_data_e1 = {{CTL_HALF{1'b0}}, ctl_sign_e1, ctl_src0_e1[CTL_HALF-2:0]};
    end else begin
      ctl_sign_data_e1 = {ctl_sign_e1, ctl_src0_e1[RDQ_DATA_W-2:0]};
    end
  end

  // Store data, with the bytes above the access size cleared
  reg [RDQ_DATA_W-1:0] ctl_store_data_e1;

  always @(*) begin
    case (ctl_format_e1)
      RDQ_FMT_D32:
      ctl_store_data_e1 = {{(RDQ_DATA_W - CTL_WORD) {1'b0}}, ctl_src0_e1[CTL_WORD-1:0]};
      RDQ_FMT_D64, RDQ_FMT_B64: ctl_store_data_e1 = {{CTL_HALF{1'b0}}, ctl_src0_e1[CTL_HALF-1:0]};
      default: ctl_store_data_e1 = ctl_src0_e1;
    endcase
  end

  always @(*) begin
    case (ctl_opcode_e1)
      RDQ_OP_MVHL: ctl_pass_data_e1 = {ctl_src0_e1[RDQ_DATA_W-1:CTL_HALF], ctl_host_e1};
      RDQ_OP_MVHH: ctl_pass_data_e1 = {ctl_host_e1, ctl_src0_e1[CTL_HALF-1:0]};
      RDQ_OP_MVRL: ctl_pass_data_e1 = {{CTL_HALF{1'b0}}, ctl_src0_e1[CTL_HALF-1:0]};
      RDQ_OP_MVRH: ctl_pass_data_e1 = {{CTL_HALF{1'b0}}, ctl_src0_e1[RDQ_DATA_W-1:CTL_HALF]};
      RDQ_OP_WRCR: ctl_pass_data_e1 = {{CTL_HALF{1'b0}}, ctl_host_e1};
      RDQ_OP_NEG, RDQ_OP_ABS, RDQ_OP_CPSGN: ctl_pass_data_e1 = ctl_sign_data_e1;
      RDQ_OP_ST: ctl_pass_data_e1 = ctl_store_data_e1;
      default: ctl_pass_data_e1 = {RDQ_DATA_W{1'b0}};
    endcase
  end

  // --------------------------------------------------------------------------
  // Pass-through parity
  // --------------------------------------------------------------------------
  // The parity of source 0 goes along with its words. A sign operation
  // changes one bit, so the parity of that word is corrected by the old and
  // the new sign rather than formed again from the data. A cleared word has
  // parity 0.
  wire ctl_old_sign_e1 = ctl_narrow_e1 ? ctl_src0_e1[CTL_HALF-1] : ctl_src0_e1[RDQ_DATA_W-1];
  wire ctl_sign_flip_e1 = ctl_old_sign_e1 ^ ctl_sign_e1;
  reg [RDQ_PAR_W-1:0] ctl_sign_par_e1;
  reg [RDQ_PAR_W-1:0] ctl_store_par_e1;
  reg [RDQ_PAR_W-1:0] ctl_pass_par_e1;

  always @(*) begin
    if (ctl_narrow_e1) begin
      ctl_sign_par_e1 = {2'b00, ctl_par0_e1[1] ^ ctl_sign_flip_e1, ctl_par0_e1[0]};
    end else begin
      ctl_sign_par_e1 = {ctl_par0_e1[3] ^ ctl_sign_flip_e1, ctl_par0_e1[2:0]};
    end
  end

  always @(*) begin
    case (ctl_format_e1)
      RDQ_FMT_D32: ctl_store_par_e1 = {3'b000, ctl_par0_e1[0]};
      RDQ_FMT_D64, RDQ_FMT_B64: ctl_store_par_e1 = {2'b00, ctl_par0_e1[1:0]};
      default: ctl_store_par_e1 = ctl_par0_e1;
    endcase
  end

  always @(*) begin
    case (ctl_opcode_e1)
      RDQ_OP_MVHL: ctl_pass_par_e1 = {ctl_par0_e1[3:2], ctl_host_par_e1};
      RDQ_OP_MVHH: ctl_pass_par_e1 = {ctl_host_par_e1, ctl_par0_e1[1:0]};
      RDQ_OP_MVRL: ctl_pass_par_e1 = {2'b00, ctl_par0_e1[1:0]};
      RDQ_OP_MVRH: ctl_pass_par_e1 = {2'b00, ctl_par0_e1[3:2]};
      RDQ_OP_WRCR: ctl_pass_par_e1 = {2'b00, ctl_host_par_e1};
      RDQ_OP_NEG, RDQ_OP_ABS, RDQ_OP_CPSGN: ctl_pass_par_e1 = ctl_sign_par_e1;
      RDQ_OP_ST: ctl_pass_par_e1 = ctl_store_par_e1;
      default: ctl_pass_par_e1 = {RDQ_PAR_W{1'b0}};
    endcase
  end

  // Stages E2 to E8 load only behind a pass-through operation.
  wire [(CTL_STAGES-1)*RDQ_DATA_W-1:0] ctl_pass_data_all;
  wire [ (CTL_STAGES-1)*RDQ_PAR_W-1:0] ctl_pass_par_all;

  genvar stage;
  generate
    for (stage = 0; stage < CTL_STAGES - 1; stage = stage + 1) begin : gen_pass
      reg  [RDQ_DATA_W-1:0] data_q;
      reg  [ RDQ_PAR_W-1:0] par_q;
      wire [RDQ_DATA_W-1:0] data_in;
      wire [ RDQ_PAR_W-1:0] par_in;

      if (stage == 0) begin : gen_first
        assign data_in = ctl_pass_data_e1;
        assign par_in  = ctl_pass_par_e1;
      end else begin : gen_next
        assign data_in = ctl_pass_data_all[(stage-1)*RDQ_DATA_W+:RDQ_DATA_W];
        assign par_in  = ctl_pass_par_all[(stage-1)*RDQ_PAR_W+:RDQ_PAR_W];
      end

      always @(posedge clk) begin
        if (ctl_valid_q[stage] && ctl_pass_q[stage]) begin
          data_q <= data_in;
          par_q  <= par_in;
        end
      end

      assign ctl_pass_data_all[stage*RDQ_DATA_W+:RDQ_DATA_W] = data_q;
      assign ctl_pass_par_all[stage*RDQ_PAR_W+:RDQ_PAR_W]    = par_q;
    end
  endgenerate

  assign ctl_pass_data_e8 = ctl_pass_data_all[(CTL_STAGES-2)*RDQ_DATA_W+:RDQ_DATA_W];
  assign ctl_pass_par_e8  = ctl_pass_par_all[(CTL_STAGES-2)*RDQ_PAR_W+:RDQ_PAR_W];

endmodule
