// ============================================================================
// rdq_res.v : residue of a field modulo 9 or 15
// ============================================================================

module rdq_res #(
    parameter integer WIDTH  = 144,
    parameter integer SIGNED = 0
) (
    input  wire             res_dec,
    input  wire [WIDTH-1:0] res_value,
    output wire [      3:0] res_out,
    output wire [      1:0] res_mod3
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

  localparam integer GROUPS = (WIDTH + 3) / 4;
  localparam integer LEVELS = ceil_log2(GROUPS);
  localparam integer LEAVES = 1 << LEVELS;
  localparam integer NODES = 2 * LEAVES - 1;
  localparam integer PAD = 4 * GROUPS - WIDTH;

  // A set top bit takes one field modulus off the value: 2^WIDTH in binary,
  // which is 2^(WIDTH mod 4) modulo 15, and a power of ten in decimal, which
  // is 1 modulo 9. The correction is added as its negation.
  localparam [3:0] WRAP_BIN = 4'd15 - (4'd1 << (WIDTH % 4));
  localparam [3:0] WRAP_DEC = 4'd8;

  // --------------------------------------------------------------------------
  // Modular sum of two groups
  // --------------------------------------------------------------------------
  // Inputs and output lie in 0 to 15 and stand for their value modulo 9 or
  // 15, so only the root is brought into the canonical range.
  function [3:0] mod_add;
    input [3:0] a;
    input [3:0] b;
    input dec;
    reg [4:0] sum;
    reg [4:0] eac;
    reg [4:0] nine;
    begin
      sum = {1'b0, a} + {1'b0, b};
      eac = {1'b0, sum[3:0]} + {4'd0, sum[4]};
      nine = (sum >= 5'd27) ? sum - 5'd27 :
             (sum >= 5'd18) ? sum - 5'd18 :
             (sum >= 5'd16) ? sum - 5'd9 : sum;
      mod_add = dec ? nine[3:0] : eac[3:0];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Group tree
  // --------------------------------------------------------------------------
  // Heap order: node n has children 2n + 1 and 2n + 2, and the leaves are
  // nodes LEAVES - 1 up. Leaves past the last group hold 0.
  wire [4*GROUPS-1:0] res_groups;
  wire [ 4*NODES-1:0] res_node;

  generate
    if (PAD > 0) begin : g_pad
      assign res_groups = {{PAD{1'b0}}, res_value};
    end else begin : g_nopad
      assign res_groups = res_value;
    end
  endgenerate

  genvar node;

  generate
    for (node = 0; node < LEAVES; node = node + 1) begin : g_leaf
      if (node < GROUPS) begin : g_group
        assign res_node[4*(LEAVES-1+node)+:4] = res_groups[4*node+:4];
      end else begin : g_empty
        assign res_node[4*(LEAVES-1+node)+:4] = 4'd0;
      end
    end

    for (node = 0; node < LEAVES - 1; node = node + 1) begin : g_sum
      assign res_node[4*node+:4] = mod_add(
          res_node[4*(2*node+1)+:4], res_node[4*(2*node+2)+:4], res_dec
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Sign and canonical form
  // --------------------------------------------------------------------------
  wire [3:0] res_wrap;
  wire [3:0] res_raw;

  generate
    if (SIGNED != 0) begin : g_signed
      assign res_wrap = res_value[WIDTH-1] ? (res_dec ? WRAP_DEC : WRAP_BIN) : 4'd0;
    end else begin : g_unsigned
      assign res_wrap = 4'd0;
    end
  endgenerate

  assign res_raw = mod_add(res_node[3:0], res_wrap, res_dec);

  assign res_out = res_dec ? ((res_raw >= 4'd9) ? res_raw - 4'd9 : res_raw) :
      ((res_raw == 4'd15) ? 4'd0 : res_raw);

  // Modulo 3: 4 is 1 modulo 3, so the two halves of the residue add.
  wire [2:0] res_half_sum = {1'b0, res_out[3:2]} + {1'b0, res_out[1:0]};

  assign res_mod3 = (res_half_sum >= 3'd6) ? 2'd0 :
      (res_half_sum >= 3'd3) ? res_half_sum[1:0] - 2'd3 : res_half_sum[1:0];

endmodule
