// ============================================================================
// rdq_bmul_xcres.v : modulo 3 check of the radix conversion converters
// ============================================================================
module rdq_bmul_xcres (
    clk,
    rst_n,
    iss_flush,
    xcres_d2b_start,
    xcres_coef_e2,
    xcres_d2b_step,
    xcres_d2b_norm,
    xcres_d2b_value,
    xcres_b2d_start,
    xcres_y,
    xcres_b2d_step,
    xcres_strip,
    xcres_bcd,
    xcres_done,
    xcres_fail_e6
);
  `include "rdq_defs.vh"
  `include "rdq_xcv.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer XCRES_VAL_W = 113;
  localparam integer XCRES_TREE_W = 256;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire iss_flush;

  input wire xcres_d2b_start;
  input wire [RDQ_COEF_W-1:0] xcres_coef_e2;
  input wire xcres_d2b_step;
  input wire xcres_d2b_norm;
  input wire [XCRES_VAL_W-1:0] xcres_d2b_value;

  input wire xcres_b2d_start;
  input wire [RDQ_XCV_INT_W-1:0] xcres_y;
  input wire xcres_b2d_step;
  input wire xcres_strip;
  input wire [RDQ_WIN_W-1:0] xcres_bcd;

  input wire xcres_done;

  output reg xcres_fail_e6;

  // ===========================================================================
  // Sources, by group, captured when their converter starts
  // ===========================================================================
  // The converters take the coefficient as a 2-digit top group and eight
  // 4-digit groups, and y as an 8-bit top group and ten 11-bit groups.
  // The group residues let the check follow the converter cycle by cycle.
  localparam integer XCRES_DIG_BITS = 4;
  localparam integer XCRES_COEF_TOP_W = 8;
  localparam integer XCRES_COEF_GROUP_W = RDQ_XCV_D2B_DIG * XCRES_DIG_BITS;
  localparam integer XCRES_COEF_GROUPS = RDQ_XCV_D2B_STEPS - 1;
  localparam integer XCRES_Y_GROUP_W = RDQ_XCV_B2D_BITS;
  localparam integer XCRES_Y_GROUPS = RDQ_XCV_B2D_STEPS - 1;
  localparam integer XCRES_Y_TOP_W = RDQ_XCV_INT_W - XCRES_Y_GROUPS * XCRES_Y_GROUP_W;
  localparam integer XCRES_QUEUE_W = 2 * XCRES_Y_GROUPS;

  function automatic [1:0] mod3_add;
    input [1:0] a;
    input [1:0] b;
    reg [2:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      mod3_add = (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
    end
  endfunction

  function automatic [1:0] mod3_neg;
    input [1:0] a;
    begin
      mod3_neg = (a == 2'd0) ? 2'd0 : 2'd3 - a;
    end
  endfunction

  // Every bit pair weighs 1 modulo 3, in binary (4 = 1) and in BCD (4 = 1
  // inside a digit, 10 = 1 between digits), so one tree of pair residues
  // serves every field. It is far shallower than the shared modulo 9 and 15
  // generator, of which the check needs only modulo 3.
  function automatic [1:0] mod3_tree;
    input [XCRES_TREE_W-1:0] value;
    reg [XCRES_TREE_W-1:0] node;
    integer count;
    integer pair;
    begin
      node = {XCRES_TREE_W{1'b0}};
      for (pair = 0; pair < XCRES_TREE_W / 2; pair = pair + 1) begin
        node[2*pair+:2] = (value[2*pair+:2] == 2'd3) ? 2'd0 : value[2*pair+:2];
      end
      for (count = XCRES_TREE_W / 4; count >= 1; count = count / 2) begin
        for (pair = 0; pair < count; pair = pair + 1) begin
          node[2*pair+:2] = mod3_add(node[4*pair+:2], node[4*pair+2+:2]);
        end
      end
      mod3_tree = node[1:0];
    end
  endfunction

  wire [1:0] xcres_coef_top_mod3 = mod3_tree(
      {{(XCRES_TREE_W - XCRES_COEF_TOP_W) {1'b0}}, xcres_coef_e2[RDQ_COEF_W-1-:XCRES_COEF_TOP_W]}
  );
  wire [1:0] xcres_y_top_mod3 = mod3_tree(
      {{(XCRES_TREE_W - XCRES_Y_TOP_W) {1'b0}}, xcres_y[RDQ_XCV_INT_W-1-:XCRES_Y_TOP_W]}
  );
  reg [2*XCRES_COEF_GROUPS-1:0] xcres_coef_groups_mod3;
  reg [XCRES_QUEUE_W-1:0] xcres_y_groups_mod3;
  integer group;

  always @(*) begin
    for (group = 0; group < XCRES_COEF_GROUPS; group = group + 1) begin
      xcres_coef_groups_mod3[2*group+:2] = mod3_tree(
        {
          {(XCRES_TREE_W - XCRES_COEF_GROUP_W) {1'b0}},
          xcres_coef_e2[group*XCRES_COEF_GROUP_W+:XCRES_COEF_GROUP_W]
        }
      );
    end
    for (group = 0; group < XCRES_Y_GROUPS; group = group + 1) begin
      xcres_y_groups_mod3[2*group+:2] =
          mod3_tree({{(XCRES_TREE_W - XCRES_Y_GROUP_W) {1'b0}},
                     xcres_y[group*XCRES_Y_GROUP_W+:XCRES_Y_GROUP_W]});
    end
  end

  // ---------------------------------------------------------------------------
  // Expected residue of the converter's value
  // ---------------------------------------------------------------------------
  // The queue holds the residues of the groups still to come, the next at
  // the top. A step of decimal to binary is value x 10^4 + group, which is
  // value + group modulo 3, and one of binary to decimal is
  // value x 2^11 + group, which is group - value.
  reg [XCRES_QUEUE_W-1:0] xcres_queue;
  reg [1:0] xcres_expect;
  reg xcres_b2d;
  reg xcres_first;

  wire [1:0] xcres_next_group = xcres_queue[XCRES_QUEUE_W-1-:2];

  always @(posedge clk) begin
    if (xcres_d2b_start) begin
      xcres_queue  <= {xcres_coef_groups_mod3, {(XCRES_QUEUE_W - 2 * XCRES_COEF_GROUPS) {1'b0}}};
      xcres_expect <= xcres_coef_top_mod3;
      xcres_b2d    <= 1'b0;
    end else if (xcres_b2d_start) begin
      xcres_queue  <= xcres_y_groups_mod3;
      xcres_expect <= xcres_y_top_mod3;
      xcres_b2d    <= 1'b1;
    end else if (xcres_d2b_step) begin
      xcres_queue  <= {xcres_queue[XCRES_QUEUE_W-3:0], 2'b00};
      xcres_expect <= mod3_add(xcres_expect, xcres_next_group);
    end else if (xcres_b2d_step) begin
      xcres_queue  <= {xcres_queue[XCRES_QUEUE_W-3:0], 2'b00};
      xcres_expect <= mod3_add(xcres_next_group, mod3_neg(xcres_expect));
    end
  end

  // ===========================================================================
  // Stage 1: converter residue, every cycle the converter holds data
  // ===========================================================================
  // Checking each cycle, and not only the finished value, is needed because
  // a flipped high bit can be carried out of the top of either converter
  // by the later steps. The dropped multiple of 2^113 or 10^36 is not 0
  // modulo 3 and can cancel the flip. The BCD of y is also read in the
  // hand-over cycle, as the window is taken from it then.
  wire xcres_d2b_live = xcres_d2b_step | xcres_d2b_norm;
  wire xcres_b2d_live = xcres_b2d_step | xcres_strip | (xcres_done & xcres_b2d);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xcres_first <= 1'b0;
    end else begin
      xcres_first <= xcres_d2b_start | xcres_b2d_start;
    end
  end

  wire [1:0] xcres_value_mod3 = mod3_tree({{(XCRES_TREE_W - XCRES_VAL_W) {1'b0}}, xcres_d2b_value});
  wire [1:0] xcres_bcd_mod3 = mod3_tree({{(XCRES_TREE_W - RDQ_WIN_W) {1'b0}}, xcres_bcd});

  reg [1:0] xcres_result;
  reg [1:0] xcres_source;
  reg xcres_s1_first;
  reg xcres_s1_live;

  always @(posedge clk) begin
    if (xcres_d2b_live | xcres_b2d_live) begin
      xcres_result   <= xcres_b2d_live ? xcres_bcd_mod3 : xcres_value_mod3;
      xcres_source   <= xcres_expect;
      xcres_s1_first <= xcres_first;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xcres_s1_live <= 1'b0;
    end else begin
      xcres_s1_live <= (xcres_d2b_live | xcres_b2d_live) & ~iss_flush;
    end
  end

  // ===========================================================================
  // Stage 2: compare, gathered until the hand-over
  // ===========================================================================
  // The first compare of a conversion overwrites, so the result of the
  // conversion before it stays until its own report two cycles after done.
  reg xcres_bad;

  always @(posedge clk) begin
    if (xcres_s1_live) begin
      xcres_bad <= (xcres_result != xcres_source) | (xcres_bad & ~xcres_s1_first);
    end
  end

  reg [1:0] xcres_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xcres_wait    <= 2'b00;
      xcres_fail_e6 <= 1'b0;
    end else if (iss_flush) begin
      xcres_wait    <= 2'b00;
      xcres_fail_e6 <= 1'b0;
    end else begin
      xcres_wait    <= {xcres_wait[0], xcres_done};
      xcres_fail_e6 <= xcres_wait[1] & xcres_bad;
    end
  end

endmodule
