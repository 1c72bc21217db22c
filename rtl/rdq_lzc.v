// ============================================================================
// rdq_lzc.v : leading-zero counter, log-depth tree
// ============================================================================

module rdq_lzc #(
    parameter integer WIDTH   = 113,
    parameter integer COUNT_W = 7
) (
    input  wire [  WIDTH-1:0] data,
    output wire [COUNT_W-1:0] count,
    output wire               zero
);

  // --------------------------------------------------------------------------
  // Tree size
  // --------------------------------------------------------------------------
  function integer ceil_log2;
    input integer value;
    integer remaining;
    begin
      ceil_log2 = 0;
      remaining = value - 1;
      while (remaining > 0) begin
        ceil_log2 = ceil_log2 + 1;
        remaining = remaining >> 1;
      end
    end
  endfunction

  // The leaf row is padded below the data with ones up to a power of two of
  // at least WIDTH + 1 leaves, so all-zero data counts exactly WIDTH without
  // a correction mux after the root.
  localparam integer LEVELS = ceil_log2(WIDTH + 1);
  localparam integer LEAVES = 1 << LEVELS;
  localparam integer NODES = 2 * LEAVES - 1;
  localparam integer PAD = LEAVES - WIDTH;

  // --------------------------------------------------------------------------
  // Node storage
  // --------------------------------------------------------------------------
  // Level l starts at node 2 * (LEAVES - (LEAVES >> l)) and holds LEAVES >> l
  // nodes, left (more significant) node first. Every node keeps a LEVELS-bit
  // count whose bits at and above its level are zero.
  wire [      LEAVES-1:0] lzc_leaf;
  wire [NODES*LEVELS-1:0] lzc_node_count;
  wire [       NODES-2:0] lzc_node_zero;

  assign lzc_leaf = {data, {PAD{1'b1}}};

  genvar level;
  genvar node;

  // Leaves
  generate
    for (node = 0; node < LEAVES; node = node + 1) begin : g_leaf
      assign lzc_node_count[node*LEVELS+:LEVELS] = {LEVELS{1'b0}};
      assign lzc_node_zero[node] = ~lzc_leaf[LEAVES-1-node];
    end
  endgenerate

  // Merge pairs
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer BASE = 2 * (LEAVES - (LEAVES >> level));
      localparam integer CHILD_BASE = 2 * (LEAVES - (LEAVES >> (level - 1)));
      localparam [LEVELS-1:0] HALF = 1 << (level - 1);

      for (node = 0; node < (LEAVES >> level); node = node + 1) begin : g_node
        localparam integer LEFT = CHILD_BASE + 2 * node;
        localparam integer RIGHT = LEFT + 1;
        localparam integer SELF = BASE + node;

        assign lzc_node_count[SELF*LEVELS+:LEVELS] = lzc_node_zero[LEFT] ?
            (lzc_node_count[RIGHT*LEVELS+:LEVELS] | HALF) :
            lzc_node_count[LEFT*LEVELS+:LEVELS];

        if (level < LEVELS) begin : g_zero
          assign lzc_node_zero[SELF] = lzc_node_zero[LEFT] & lzc_node_zero[RIGHT];
        end
      end
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  wire [LEVELS-1:0] lzc_root_count = lzc_node_count[(NODES-1)*LEVELS+:LEVELS];

  generate
    if (COUNT_W > LEVELS) begin : g_count_wide
      assign count = {{(COUNT_W - LEVELS) {1'b0}}, lzc_root_count};
    end else begin : g_count_narrow
      assign count = lzc_root_count[COUNT_W-1:0];
    end
  endgenerate

  assign zero = ~|data;

endmodule
