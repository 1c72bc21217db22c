// ============================================================================
// rdq_iss_ctl.v : per-stage control line, E1 to E8
// ============================================================================

module rdq_iss_ctl (
    clk,
    rst_n,
    ctl_flush,
    ctl_issue,
    ctl_opcode,
    ctl_format,
    ctl_rm,
    ctl_index,
    ctl_arith,
    ctl_pass,
    ctl_src0_e1,
    ctl_host_e1,
    ctl_valid_all,
    ctl_opcode_all,
    ctl_format_all,
    ctl_rm_all,
    ctl_index_e8,
    ctl_arith_e8,
    ctl_pass_e8,
    ctl_pass_data_e8
);

  `include "rdq_defs.vh"

  localparam integer CTL_STAGES = RDQ_LAT_PIPE;
  localparam integer CTL_HALF = RDQ_DATA_W / 2;

  input wire clk;
  input wire rst_n;
  input wire ctl_flush;

  // Operation leaving IS
  input wire ctl_issue;
  input wire [RDQ_OPC_W-1:0] ctl_opcode;
  input wire [RDQ_FMT_W-1:0] ctl_format;
  input wire [RDQ_RM_W-1:0] ctl_rm;
  input wire [RDQ_CB_IDX_W-1:0] ctl_index;
  input wire ctl_arith;
  input wire ctl_pass;

  // E1 input flops, for the pass-through result
  input wire [RDQ_DATA_W-1:0] ctl_src0_e1;
  input wire [RDQ_HOST_W-1:0] ctl_host_e1;

  // Stage N in bit or field N-1
  output wire [CTL_STAGES-1:0] ctl_valid_all;
  output wire [CTL_STAGES*RDQ_OPC_W-1:0] ctl_opcode_all;
  output wire [CTL_STAGES*RDQ_FMT_W-1:0] ctl_format_all;
  output wire [CTL_STAGES*RDQ_RM_W-1:0] ctl_rm_all;

  // E8
  output wire [RDQ_CB_IDX_W-1:0] ctl_index_e8;
  output wire ctl_arith_e8;
  output wire ctl_pass_e8;
  output wire [RDQ_DATA_W-1:0] ctl_pass_data_e8;

  // --------------------------------------------------------------------------
  // Control shift register
  // --------------------------------------------------------------------------
  reg [             CTL_STAGES-1:0] ctl_valid_q;
  reg [             CTL_STAGES-1:0] ctl_arith_q;
  reg [             CTL_STAGES-1:0] ctl_pass_q;
  reg [   CTL_STAGES*RDQ_OPC_W-1:0] ctl_opcode_q;
  reg [   CTL_STAGES*RDQ_FMT_W-1:0] ctl_format_q;
  reg [    CTL_STAGES*RDQ_RM_W-1:0] ctl_rm_q;
  reg [CTL_STAGES*RDQ_CB_IDX_W-1:0] ctl_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_valid_q  <= {CTL_STAGES{1'b0}};
      ctl_arith_q  <= {CTL_STAGES{1'b0}};
      ctl_pass_q   <= {CTL_STAGES{1'b0}};
      ctl_opcode_q <= {(CTL_STAGES * RDQ_OPC_W) {1'b0}};
      ctl_format_q <= {(CTL_STAGES * RDQ_FMT_W) {1'b0}};
      ctl_rm_q     <= {(CTL_STAGES * RDQ_RM_W) {1'b0}};
      ctl_index_q  <= {(CTL_STAGES * RDQ_CB_IDX_W) {1'b0}};
    end else begin
      ctl_valid_q  <= ctl_flush ? {CTL_STAGES{1'b0}} : {ctl_valid_q[CTL_STAGES-2:0], ctl_issue};
      ctl_arith_q  <= {ctl_arith_q[CTL_STAGES-2:0], ctl_arith};
      ctl_pass_q   <= {ctl_pass_q[CTL_STAGES-2:0], ctl_pass};
      ctl_opcode_q <= {ctl_opcode_q[(CTL_STAGES-1)*RDQ_OPC_W-1:0], ctl_opcode};
      ctl_format_q <= {ctl_format_q[(CTL_STAGES-1)*RDQ_FMT_W-1:0], ctl_format};
      ctl_rm_q     <= {ctl_rm_q[(CTL_STAGES-1)*RDQ_RM_W-1:0], ctl_rm};
      ctl_index_q  <= {ctl_index_q[(CTL_STAGES-1)*RDQ_CB_IDX_W-1:0], ctl_index};
    end
  end

  assign ctl_valid_all  = ctl_valid_q;
  assign ctl_opcode_all = ctl_opcode_q;
  assign ctl_format_all = ctl_format_q;
  assign ctl_rm_all     = ctl_rm_q;
  assign ctl_index_e8   = ctl_index_q[(CTL_STAGES-1)*RDQ_CB_IDX_W+:RDQ_CB_IDX_W];
  assign ctl_arith_e8   = ctl_arith_q[CTL_STAGES-1];
  assign ctl_pass_e8    = ctl_pass_q[CTL_STAGES-1];

  // --------------------------------------------------------------------------
  // Pass-through result
  // --------------------------------------------------------------------------
  // Formed in E1 from the operand and host flops, then carried to E8. For a
  // half move the operand is the destination register, read as source 0.
  wire [ RDQ_OPC_W-1:0] ctl_opcode_e1 = ctl_opcode_q[RDQ_OPC_W-1:0];
  reg  [RDQ_DATA_W-1:0] ctl_pass_data_e1;

  always @(*) begin
    case (ctl_opcode_e1)
      RDQ_OP_MVHL: ctl_pass_data_e1 = {ctl_src0_e1[RDQ_DATA_W-1:CTL_HALF], ctl_host_e1};
      RDQ_OP_MVHH: ctl_pass_data_e1 = {ctl_host_e1, ctl_src0_e1[CTL_HALF-1:0]};
      RDQ_OP_MVRL: ctl_pass_data_e1 = {{CTL_HALF{1'b0}}, ctl_src0_e1[CTL_HALF-1:0]};
      RDQ_OP_MVRH: ctl_pass_data_e1 = {{CTL_HALF{1'b0}}, ctl_src0_e1[RDQ_DATA_W-1:CTL_HALF]};
      RDQ_OP_WRCR: ctl_pass_data_e1 = {{CTL_HALF{1'b0}}, ctl_host_e1};
      default:     ctl_pass_data_e1 = {RDQ_DATA_W{1'b0}};
    endcase
  end

  // Stages E2 to E8 load only behind a pass-through operation.
  wire [(CTL_STAGES-1)*RDQ_DATA_W-1:0] ctl_pass_data_all;

  genvar stage;
  generate
    for (stage = 0; stage < CTL_STAGES - 1; stage = stage + 1) begin : gen_pass
      reg  [RDQ_DATA_W-1:0] data_q;
      wire [RDQ_DATA_W-1:0] data_in;

      if (stage == 0) begin : gen_first
        assign data_in = ctl_pass_data_e1;
      end else begin : gen_next
        assign data_in = ctl_pass_data_all[(stage-1)*RDQ_DATA_W+:RDQ_DATA_W];
      end

      always @(posedge clk) begin
        if (ctl_valid_q[stage] && ctl_pass_q[stage]) begin
          data_q <= data_in;
        end
      end

      assign ctl_pass_data_all[stage*RDQ_DATA_W+:RDQ_DATA_W] = data_q;
    end
  endgenerate

  assign ctl_pass_data_e8 = ctl_pass_data_all[(CTL_STAGES-2)*RDQ_DATA_W+:RDQ_DATA_W];

endmodule
