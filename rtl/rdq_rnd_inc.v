// ============================================================================
// rdq_rnd_inc.v : BCD or binary incrementer, prefix form
// ============================================================================
module rdq_rnd_inc (
    inc_dec,
    inc_in,
    inc_one,
    inc_out,
    inc_cout
);

  parameter integer DIGITS = 34;
  localparam integer WIDTH = 4 * DIGITS;

  input wire inc_dec;
  input wire [WIDTH-1:0] inc_in;
  input wire inc_one;
  output wire [WIDTH-1:0] inc_out;
  output wire inc_cout;

  // ---------------------------------------------------------------------------
  // Saturated positions
  // ---------------------------------------------------------------------------
  // A carry passes a digit equal to 9 or a bit equal to 1. Binary positions
  // are bits and decimal positions are digits, so both run one tree of
  // WIDTH leaves with the digit flag repeated on its four bits.
  wire [WIDTH-1:0] inc_full;

  genvar index;
  generate
    for (index = 0; index < WIDTH; index = index + 1) begin : g_full
      localparam integer BASE = index - (index % 4);
      wire nine = inc_in[BASE+:4] == 4'd9;
      // Inside a digit only the lowest bit of the run counts
      wire digit_top = (index % 4) == 0;

      assign inc_full[index] = inc_dec ? (digit_top ? nine : 1'b1) : inc_in[index];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Prefix AND
  // ---------------------------------------------------------------------------
  localparam integer LEVELS = 8;
  wire [WIDTH*(LEVELS+1)-1:0] inc_row;

  assign inc_row[0+:WIDTH] = inc_full;

  genvar level;
  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer DIST = 1 << (level - 1);
      for (index = 0; index < WIDTH; index = index + 1) begin : g_node
        if (index >= DIST) begin : g_merge
          assign inc_row[level*WIDTH+index] = inc_row[(level-1)*WIDTH+index] &
              inc_row[(level-1)*WIDTH+index-DIST];
        end else begin : g_pass
          assign inc_row[level*WIDTH+index] = inc_row[(level-1)*WIDTH+index];
        end
      end
    end
  endgenerate

  wire [WIDTH-1:0] inc_all = inc_row[LEVELS*WIDTH+:WIDTH];

  // Carry into each position
  wire [WIDTH-1:0] inc_carry = {inc_all[WIDTH-2:0], 1'b1} & {WIDTH{inc_one}};

  // ---------------------------------------------------------------------------
  // Sum
  // ---------------------------------------------------------------------------
  generate
    for (index = 0; index < DIGITS; index = index + 1) begin : g_sum
      wire [3:0] digit = inc_in[4*index+:4];
      wire [3:0] bits = inc_carry[4*index+:4];
      wire carry = inc_carry[4*index];
      wire [3:0] next = (digit == 4'd9) ? 4'd0 : digit + 4'd1;

      assign inc_out[4*index+:4] = inc_dec ? (carry ? next : digit) : (digit ^ bits);
    end
  endgenerate

  assign inc_cout = inc_one & inc_all[WIDTH-1];

endmodule
