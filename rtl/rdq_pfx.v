// ============================================================================
// rdq_pfx.v : Kogge-Stone carry tree, split over two stages
// ============================================================================
module rdq_pfx (
    clk,
    grp_gen,
    grp_prop,
    pfx_carry0,
    pfx_carry1,
    pfx_cout0,
    pfx_cout1
);

  // ---------------------------------------------------------------------------
  // Size
  // ---------------------------------------------------------------------------
  // GROUPS groups of 4 bits (one BCD digit each). Levels 1 to SPLIT are
  // evaluated before the register, the rest after it.
  parameter integer GROUPS = 36;
  parameter integer LEVELS = 6;
  parameter integer SPLIT = 3;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire [GROUPS-1:0] grp_gen;
  input wire [GROUPS-1:0] grp_prop;

  // Carry into each group with carry-in 0 and 1 at group 0 (after the split)
  output wire [GROUPS-1:0] pfx_carry0;
  output wire [GROUPS-1:0] pfx_carry1;
  output wire pfx_cout0;
  output wire pfx_cout1;

  // ---------------------------------------------------------------------------
  // Tree rows
  // ---------------------------------------------------------------------------
  // Row l holds G[i:i-2^l+1] and P of the same span. Row SPLIT is taken from
  // the register.
  wire [GROUPS*(LEVELS+1)-1:0] pfx_gen_row;
  wire [GROUPS*(LEVELS+1)-1:0] pfx_prop_row;
  wire [GROUPS-1:0] pfx_gen_mid;
  wire [GROUPS-1:0] pfx_prop_mid;
  reg [GROUPS-1:0] pfx_gen_reg;
  reg [GROUPS-1:0] pfx_prop_reg;

  assign pfx_gen_row[0+:GROUPS]  = grp_gen;
  assign pfx_prop_row[0+:GROUPS] = grp_prop;

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer DIST = 1 << (level - 1);
      wire [GROUPS-1:0] gen_in;
      wire [GROUPS-1:0] prop_in;

      if (level == SPLIT + 1) begin : g_from_reg
        assign gen_in  = pfx_gen_reg;
        assign prop_in = pfx_prop_reg;
      end else begin : g_from_row
        assign gen_in  = pfx_gen_row[(level-1)*GROUPS+:GROUPS];
        assign prop_in = pfx_prop_row[(level-1)*GROUPS+:GROUPS];
      end

      for (node = 0; node < GROUPS; node = node + 1) begin : g_node
        if (node >= DIST) begin : g_merge
          assign pfx_gen_row[level*GROUPS+node] = gen_in[node] | (prop_in[node] & gen_in[node-DIST]);
          assign pfx_prop_row[level*GROUPS+node] = prop_in[node] & prop_in[node-DIST];
        end else begin : g_pass
          assign pfx_gen_row[level*GROUPS+node]  = gen_in[node];
          assign pfx_prop_row[level*GROUPS+node] = prop_in[node];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------
  assign pfx_gen_mid  = pfx_gen_row[SPLIT*GROUPS+:GROUPS];
  assign pfx_prop_mid = pfx_prop_row[SPLIT*GROUPS+:GROUPS];

  always @(posedge clk) begin
    pfx_gen_reg  <= pfx_gen_mid;
    pfx_prop_reg <= pfx_prop_mid;
  end

  // ---------------------------------------------------------------------------
  // Group carries
  // ---------------------------------------------------------------------------
  wire [GROUPS-1:0] pfx_gen_all = pfx_gen_row[LEVELS*GROUPS+:GROUPS];
  wire [GROUPS-1:0] pfx_prop_all = pfx_prop_row[LEVELS*GROUPS+:GROUPS];

  assign pfx_carry0 = {pfx_gen_all[GROUPS-2:0], 1'b0};
  assign pfx_carry1 = {pfx_gen_all[GROUPS-2:0] | pfx_prop_all[GROUPS-2:0], 1'b1};
  assign pfx_cout0  = pfx_gen_all[GROUPS-1];
  assign pfx_cout1  = pfx_gen_all[GROUPS-1] | pfx_prop_all[GROUPS-1];

endmodule
