// ============================================================================
// rdq_add_res.v : residue check of the compound adder
// ============================================================================
module rdq_add_res (
    clk,
    rst_n,
    iss_valid_e4,
    iss_opcode_e4,
    mul_valid_e4,
    aln_spec_e4,
    mul_spec_e4,
    add_dec_e4,
    add_xi_e4,
    add_ys_e4,
    add_grp_gen_e4,
    add_grp_prop_e4,
    add_carry0_e5,
    add_carry1_e5,
    add_cout0_e5,
    add_cout1_e5,
    add_dec_e5,
    add_h0_e6,
    add_h1_e6,
    add_hc_e6,
    add_cout_e6,
    add_cout1_e6,
    add_chk_e8
);
  `include "rdq_defs.vh"
  `include "rdq_add.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire iss_valid_e4;
  input wire [RDQ_OPC_W-1:0] iss_opcode_e4;
  input wire mul_valid_e4;
  input wire aln_spec_e4;
  input wire mul_spec_e4;
  input wire add_dec_e4;
  input wire [RDQ_WIN_W-1:0] add_xi_e4;
  input wire [RDQ_WIN_W-1:0] add_ys_e4;
  input wire [RDQ_WIN_DIG-1:0] add_grp_gen_e4;
  input wire [RDQ_WIN_DIG-1:0] add_grp_prop_e4;

  // Carry into group 0 is the constant carry-in of each sum
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RDQ_WIN_DIG-1:0] add_carry0_e5;
  input wire [RDQ_WIN_DIG-1:0] add_carry1_e5;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire add_cout0_e5;
  input wire add_cout1_e5;
  input wire add_dec_e5;

  input wire [RDQ_WIN_W-1:0] add_h0_e6;
  input wire [RDQ_WIN_W-1:0] add_h1_e6;
  input wire [RDQ_WIN_W-1:0] add_hc_e6;
  input wire add_cout_e6;
  input wire add_cout1_e6;

  output reg add_chk_e8;

  localparam integer RES_W = 4;
  localparam integer RES_PAIR_W = 2 * ADD_DIG_BITS;
  localparam integer RES_FIELD_W = RDQ_WIN_W + RES_W;
  localparam integer RES_SPLIT = 2;
  localparam integer RES_LEVELS = 6;

  genvar group;
  genvar level;

  // ===========================================================================
  // E4
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Judged operations
  // ---------------------------------------------------------------------------
  // Moves, sign operations, class, memory and control operations may hand
  // raw register bits to the adder, which are no BCD digits in a decimal
  // format, so only the operations that add are judged. A result of the
  // special path does not use the sum, and its operands need not meet the
  // adder's contract (MIN and MAX inject into nonzero digits of X), so it is
  // not judged either.
  reg res_add_op_e4;

  always @* begin
    case (iss_opcode_e4)
      RDQ_OP_ADD, RDQ_OP_SUB, RDQ_OP_CMPQ, RDQ_OP_CMPS, RDQ_OP_MIN, RDQ_OP_MAX, RDQ_OP_QUANT,
      RDQ_OP_SAMEQ, RDQ_OP_RINT, RDQ_OP_RINTX, RDQ_OP_SCALEB, RDQ_OP_LOGB, RDQ_OP_CVTW,
      RDQ_OP_CVTN, RDQ_OP_CVTSF, RDQ_OP_CVTUF, RDQ_OP_CVTFS, RDQ_OP_CVTFU, RDQ_OP_CVTD32,
      RDQ_OP_CVTD64, RDQ_OP_CVTD128, RDQ_OP_CVTB64, RDQ_OP_CVTB128:
      res_add_op_e4 = 1'b1;
      default: res_add_op_e4 = 1'b0;
    endcase
  end

  wire res_spec_e4 = mul_valid_e4 ? mul_spec_e4 : aln_spec_e4;
  wire res_valid_e4 = (mul_valid_e4 | (iss_valid_e4 & res_add_op_e4)) & ~res_spec_e4;

  // ---------------------------------------------------------------------------
  // Operand residues, one per digit pair
  // ---------------------------------------------------------------------------
  // Only the first tree level is placed behind the injection in E4, to keep
  // the long E4 path of the adder short. The other levels run in E5.
  wire [RDQ_WIN_W-1:0] res_pair_e4;

  generate
    for (group = 0; group < RDQ_WIN_DIG; group = group + 1) begin : g_pair
      /* verilator lint_off UNUSEDSIGNAL */
      wire [1:0] mod3;
      /* verilator lint_on UNUSEDSIGNAL */

      rdq_res #(
          .WIDTH (RES_PAIR_W),
          .SIGNED(0)
      ) u_res (
          .res_dec(add_dec_e4),
          .res_value({
            add_ys_e4[group*ADD_DIG_BITS+:ADD_DIG_BITS], add_xi_e4[group*ADD_DIG_BITS+:ADD_DIG_BITS]
          }),
          .res_out(res_pair_e4[group*RES_W+:RES_W]),
          .res_mod3(mod3)
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Carry node copy
  // ---------------------------------------------------------------------------
  // Levels 1 and 2 of the carry tree once more, from the same group signals.
  // Row l holds G and P of the span of 2^l groups ending at each group.
  wire [RDQ_WIN_DIG*(RES_LEVELS+1)-1:0] res_gen_row;
  wire [RDQ_WIN_DIG*(RES_LEVELS+1)-1:0] res_prop_row;
  reg [RDQ_WIN_DIG-1:0] res_node_gen_e5;
  reg [RDQ_WIN_DIG-1:0] res_node_prop_e5;

  // Synthesis shares equal gates, so the copy's levels get gates of their
  // own (dont_touch), which stop at the group signals (keep).
  (* keep = "true" *) wire [RDQ_WIN_DIG-1:0] res_grp_gen_e4 = add_grp_gen_e4;
  (* keep = "true" *) wire [RDQ_WIN_DIG-1:0] res_grp_prop_e4 = add_grp_prop_e4;
  (* dont_touch = "true" *) wire [RDQ_WIN_DIG-1:0] res_node_gen_e4;
  (* dont_touch = "true" *) wire [RDQ_WIN_DIG-1:0] res_node_prop_e4;

  assign res_gen_row[0+:RDQ_WIN_DIG] = res_grp_gen_e4;
  assign res_prop_row[0+:RDQ_WIN_DIG] = res_grp_prop_e4;
  assign res_node_gen_e4 = res_gen_row[RES_SPLIT*RDQ_WIN_DIG+:RDQ_WIN_DIG];
  assign res_node_prop_e4 = res_prop_row[RES_SPLIT*RDQ_WIN_DIG+:RDQ_WIN_DIG];

  generate
    for (level = 1; level <= RES_LEVELS; level = level + 1) begin : g_level
      localparam integer DIST = 1 << (level - 1);
      wire [RDQ_WIN_DIG-1:0] gen_in;
      wire [RDQ_WIN_DIG-1:0] prop_in;

      if (level == RES_SPLIT + 1) begin : g_from_reg
        assign gen_in  = res_node_gen_e5;
        assign prop_in = res_node_prop_e5;
      end else begin : g_from_row
        assign gen_in  = res_gen_row[(level-1)*RDQ_WIN_DIG+:RDQ_WIN_DIG];
        assign prop_in = res_prop_row[(level-1)*RDQ_WIN_DIG+:RDQ_WIN_DIG];
      end

      for (group = 0; group < RDQ_WIN_DIG; group = group + 1) begin : g_node
        if (group >= DIST) begin : g_merge
          assign res_gen_row[level*RDQ_WIN_DIG+group] = gen_in[group] |
              (prop_in[group] & gen_in[group-DIST]);
          assign res_prop_row[level*RDQ_WIN_DIG+group] = prop_in[group] & prop_in[group-DIST];
        end else begin : g_pass
          assign res_gen_row[level*RDQ_WIN_DIG+group]  = gen_in[group];
          assign res_prop_row[level*RDQ_WIN_DIG+group] = prop_in[group];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // E4 to E5 register
  // ---------------------------------------------------------------------------
  reg [RDQ_WIN_W-1:0] res_pair_e5;
  reg res_dec_e5;
  reg res_valid_e5;

  always @(posedge clk) begin
    res_pair_e5 <= res_pair_e4;
    res_dec_e5  <= add_dec_e4;
  end

  // The node copy must stay a register of its own, because synthesis would
  // otherwise join it with the adder's equal nodes.
  (* dont_touch = "true" *)
  always @(posedge clk) begin
    res_node_gen_e5  <= res_node_gen_e4;
    res_node_prop_e5 <= res_node_prop_e4;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) res_valid_e5 <= 1'b0;
    else res_valid_e5 <= res_valid_e4;
  end

  // ===========================================================================
  // E5
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Predicted residue of X + Y
  // ---------------------------------------------------------------------------
  wire [RES_W-1:0] res_pred_e5;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] res_pred_mod3_e5;
  /* verilator lint_on UNUSEDSIGNAL */

  rdq_res #(
      .WIDTH (RDQ_WIN_W),
      .SIGNED(0)
  ) u_pred (
      .res_dec  (res_dec_e5),
      .res_value(res_pair_e5),
      .res_out  (res_pred_e5),
      .res_mod3 (res_pred_mod3_e5)
  );

  // ---------------------------------------------------------------------------
  // Carry node compare
  // ---------------------------------------------------------------------------
  // The copy goes through the upper levels of its own and its group carries
  // must equal those of the adder's tree, for carry-in 0 and 1.
  wire [RDQ_WIN_DIG-1:0] res_gen_all_e5 = res_gen_row[RES_LEVELS*RDQ_WIN_DIG+:RDQ_WIN_DIG];
  wire [RDQ_WIN_DIG-1:0] res_prop_all_e5 = res_prop_row[RES_LEVELS*RDQ_WIN_DIG+:RDQ_WIN_DIG];
  wire [RDQ_WIN_DIG-1:0] res_dout0_e5 = {add_cout0_e5, add_carry0_e5[RDQ_WIN_DIG-1:1]};
  wire [RDQ_WIN_DIG-1:0] res_dout1_e5 = {add_cout1_e5, add_carry1_e5[RDQ_WIN_DIG-1:1]};
  wire res_node_bad_e5 = |({res_dout0_e5, res_dout1_e5} ^
      {res_gen_all_e5, res_gen_all_e5 | res_prop_all_e5});

  // A wrong radix in the digit correction can shift the sum by a multiple
  // of 9, so the adder's radix flop is compared with the copy as well.
  wire res_dec_bad_e5 = res_dec_e5 ^ add_dec_e5;

  // ---------------------------------------------------------------------------
  // E5 to E6 register
  // ---------------------------------------------------------------------------
  reg [RES_W-1:0] res_pred_e6;
  reg res_dec_e6;
  reg res_node_bad_e6;
  reg res_valid_e6;

  always @(posedge clk) begin
    res_pred_e6     <= res_pred_e5;
    res_dec_e6      <= res_dec_e5;
    res_node_bad_e6 <= res_node_bad_e5 | res_dec_bad_e5;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) res_valid_e6 <= 1'b0;
    else res_valid_e6 <= res_valid_e5;
  end

  // ===========================================================================
  // E6
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Residues of the results
  // ---------------------------------------------------------------------------
  // A carry out of the 144-bit or 36-digit field weighs 1 in both checks, so
  // it enters the tree as one more group. The complement field is summed
  // with the prediction and must give the carry out of H0.
  wire [RES_W-1:0] res_sum0_e6;
  wire [RES_W-1:0] res_sum1_e6;
  wire [RES_W-1:0] res_comp_e6;
  wire [RES_W-1:0] res_pred1_e6;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] res_mod3_e6;
  /* verilator lint_on UNUSEDSIGNAL */

  rdq_res #(
      .WIDTH (RES_FIELD_W),
      .SIGNED(0)
  ) u_sum0 (
      .res_dec  (res_dec_e6),
      .res_value({3'd0, add_cout_e6, add_h0_e6}),
      .res_out  (res_sum0_e6),
      .res_mod3 (res_mod3_e6[1:0])
  );

  rdq_res #(
      .WIDTH (RES_FIELD_W),
      .SIGNED(0)
  ) u_sum1 (
      .res_dec  (res_dec_e6),
      .res_value({3'd0, add_cout1_e6, add_h1_e6}),
      .res_out  (res_sum1_e6),
      .res_mod3 (res_mod3_e6[3:2])
  );

  rdq_res #(
      .WIDTH (RES_FIELD_W),
      .SIGNED(0)
  ) u_comp (
      .res_dec  (res_dec_e6),
      .res_value({res_pred_e6, add_hc_e6}),
      .res_out  (res_comp_e6),
      .res_mod3 (res_mod3_e6[5:4])
  );

  rdq_res #(
      .WIDTH (2 * RES_W),
      .SIGNED(0)
  ) u_pred1 (
      .res_dec  (res_dec_e6),
      .res_value({4'd1, res_pred_e6}),
      .res_out  (res_pred1_e6),
      .res_mod3 (res_mod3_e6[7:6])
  );

  // ---------------------------------------------------------------------------
  // E6 to E7 register
  // ---------------------------------------------------------------------------
  reg [RES_W-1:0] res_sum0_e7;
  reg [RES_W-1:0] res_sum1_e7;
  reg [RES_W-1:0] res_comp_e7;
  reg [RES_W-1:0] res_pred_e7;
  reg [RES_W-1:0] res_pred1_e7;
  reg res_cout_e7;
  reg res_node_bad_e7;
  reg res_valid_e7;

  always @(posedge clk) begin
    res_sum0_e7     <= res_sum0_e6;
    res_sum1_e7     <= res_sum1_e6;
    res_comp_e7     <= res_comp_e6;
    res_pred_e7     <= res_pred_e6;
    res_pred1_e7    <= res_pred1_e6;
    res_cout_e7     <= add_cout_e6;
    res_node_bad_e7 <= res_node_bad_e6;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) res_valid_e7 <= 1'b0;
    else res_valid_e7 <= res_valid_e6;
  end

  // ===========================================================================
  // E7
  // ===========================================================================

  // ---------------------------------------------------------------------------
  // Compare
  // ---------------------------------------------------------------------------
  wire res_bad_e7 = res_node_bad_e7 | (res_sum0_e7 != res_pred_e7) |
      (res_sum1_e7 != res_pred1_e7) | (res_comp_e7 != {3'd0, res_cout_e7});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) add_chk_e8 <= 1'b0;
    else add_chk_e8 <= res_valid_e7 & res_bad_e7;
  end

endmodule
