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
  // Sizes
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
  localparam integer PAD = 4 * GROUPS - WIDTH;

  // The sum of the groups and the correction below fits 12 bits up to 271
  // groups; the folds take exactly 12.
  localparam integer SUM_W = 12;

  // A set top bit takes one field modulus off the value: 2^WIDTH in binary,
  // which is 2^(WIDTH mod 4) modulo 15, and a power of ten in decimal, which
  // is 1 modulo 9. The correction is added as its negation.
  localparam [3:0] WRAP_BIN = 4'd15 - (4'd1 << (WIDTH % 4));
  localparam [3:0] WRAP_DEC = 4'd8;

  // --------------------------------------------------------------------------
  // Exact sum of the groups
  // --------------------------------------------------------------------------
  // Every group weighs 1 modulo either modulus (16 modulo 15, 10 modulo 9),
  // so the field and the plain sum of its groups agree modulo both. One sum
  // of all groups is built as a carry-save tree, which is far shallower than
  // a tree of modular adds, and only its 12-bit total is reduced.
  wire [4*GROUPS-1:0] res_groups;
  wire [       3:0] res_wrap;

  generate
    if (PAD > 0) begin : g_pad
      assign res_groups = {{PAD{1'b0}}, res_value};
    end else begin : g_nopad
      assign res_groups = res_value;
    end
  endgenerate

  generate
    if (SIGNED != 0) begin : g_signed
      assign res_wrap = res_value[WIDTH-1] ? (res_dec ? WRAP_DEC : WRAP_BIN) : 4'd0;
    end else begin : g_unsigned
      assign res_wrap = 4'd0;
    end
  endgenerate

  // Heap order: node n has children 2n + 1 and 2n + 2, and the leaves are
  // nodes LEAVES - 1 up. Leaves past the last group hold 0.
  localparam integer LEVELS = ceil_log2(GROUPS);
  localparam integer LEAVES = 1 << LEVELS;
  localparam integer NODES = 2 * LEAVES - 1;

  wire [SUM_W*NODES-1:0] res_node;
  wire [    SUM_W-1:0] res_sum;

  genvar node;

  generate
    for (node = 0; node < LEAVES; node = node + 1) begin : g_leaf
      if (node < GROUPS) begin : g_group
        assign res_node[SUM_W*(LEAVES-1+node)+:SUM_W] = {{(SUM_W - 4) {1'b0}}, res_groups[4*node+:4]};
      end else begin : g_empty
        assign res_node[SUM_W*(LEAVES-1+node)+:SUM_W] = {SUM_W{1'b0}};
      end
    end

    for (node = 0; node < LEAVES - 1; node = node + 1) begin : g_sum
      assign res_node[SUM_W*node+:SUM_W] = res_node[SUM_W*(2*node+1)+:SUM_W] +
          res_node[SUM_W*(2*node+2)+:SUM_W];
    end
  endgenerate

  assign res_sum = res_node[SUM_W-1:0] + {{(SUM_W - 4) {1'b0}}, res_wrap};

  // --------------------------------------------------------------------------
  // Modulo 15
  // --------------------------------------------------------------------------
  // 16 is 1 modulo 15, so the nibbles of the sum add, twice more with an
  // end-around carry.
  wire [5:0] res_bin_fold = {2'd0, res_sum[3:0]} + {2'd0, res_sum[7:4]} + {2'd0, res_sum[11:8]};
  wire [4:0] res_bin_eac = {1'b0, res_bin_fold[3:0]} + {3'd0, res_bin_fold[5:4]};
  wire [3:0] res_bin_raw = res_bin_eac[3:0] + {3'd0, res_bin_eac[4]};
  wire [3:0] res_bin = (res_bin_raw == 4'd15) ? 4'd0 : res_bin_raw;

  // --------------------------------------------------------------------------
  // Modulo 9
  // --------------------------------------------------------------------------
  // 8 is -1 modulo 9, so the octal digits of the sum add with alternating
  // signs. 18 keeps the total positive, between 4 and 32.
  function [3:0] mod9_fold;
    input [SUM_W-1:0] sum;
    reg [5:0] alt;
    reg [5:0] rem;
    begin
      alt = 6'd18 + {3'd0, sum[2:0]} + {3'd0, sum[8:6]} - {3'd0, sum[5:3]} - {3'd0, sum[11:9]};
      rem = (alt >= 6'd27) ? alt - 6'd27 : (alt >= 6'd18) ? alt - 6'd18 :
          (alt >= 6'd9) ? alt - 6'd9 : alt;
      mod9_fold = rem[3:0];
    end
  endfunction

  wire [3:0] res_dec_mod = mod9_fold(res_sum);

  assign res_out = res_dec ? res_dec_mod : res_bin;

  // Modulo 3: 4 is 1 modulo 3, so the two halves of the residue add.
  wire [2:0] res_half_sum = {1'b0, res_out[3:2]} + {1'b0, res_out[1:0]};

  assign res_mod3 = (res_half_sum >= 3'd6) ? 2'd0 :
      (res_half_sum >= 3'd3) ? res_half_sum[1:0] - 2'd3 : res_half_sum[1:0];

endmodule
