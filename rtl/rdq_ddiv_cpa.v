// ============================================================================
// rdq_ddiv_cpa.v : BCD carry-propagate adder with a prefix carry tree
// ============================================================================
module rdq_ddiv_cpa (
    cpa_a,
    cpa_b,
    cpa_sum
);

  parameter integer DIGITS = 35;

  localparam integer LEVELS = $clog2(DIGITS);
  localparam integer WIDTH = 4 * DIGITS;

  input wire [WIDTH-1:0] cpa_a;
  input wire [WIDTH-1:0] cpa_b;
  output wire [WIDTH-1:0] cpa_sum;

  // ---------------------------------------------------------------------------
  // Digit generate and propagate
  // ---------------------------------------------------------------------------
  wire [5*DIGITS-1:0] cpa_raw;
  wire [  DIGITS-1:0] cpa_gen;
  wire [  DIGITS-1:0] cpa_prop;

  genvar digit;
  genvar level;
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      assign cpa_raw[5*digit+:5] = {1'b0, cpa_a[4*digit+:4]} + {1'b0, cpa_b[4*digit+:4]};
      assign cpa_gen[digit] = cpa_raw[5*digit+:5] >= 5'd10;
      assign cpa_prop[digit] = cpa_raw[5*digit+:5] == 5'd9;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Kogge-Stone tree
  // ---------------------------------------------------------------------------
  wire [DIGITS*(LEVELS+1)-1:0] cpa_gen_row;
  wire [DIGITS*(LEVELS+1)-1:0] cpa_prop_row;

  assign cpa_gen_row[0+:DIGITS]  = cpa_gen;
  assign cpa_prop_row[0+:DIGITS] = cpa_prop;

  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      localparam integer DIST = 1 << (level - 1);
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_node
        if (digit >= DIST) begin : g_merge
          assign cpa_gen_row[level*DIGITS+digit] = cpa_gen_row[(level-1)*DIGITS+digit] |
              (cpa_prop_row[(level-1)*DIGITS+digit] & cpa_gen_row[(level-1)*DIGITS+digit-DIST]);
          assign cpa_prop_row[level*DIGITS+digit] = cpa_prop_row[(level-1)*DIGITS+digit] &
              cpa_prop_row[(level-1)*DIGITS+digit-DIST];
        end else begin : g_pass
          assign cpa_gen_row[level*DIGITS+digit]  = cpa_gen_row[(level-1)*DIGITS+digit];
          assign cpa_prop_row[level*DIGITS+digit] = cpa_prop_row[(level-1)*DIGITS+digit];
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Sum digits
  // ---------------------------------------------------------------------------
  wire [DIGITS-2:0] cpa_gen_low = cpa_gen_row[LEVELS*DIGITS+:DIGITS-1];
  wire [DIGITS-1:0] cpa_carry = {cpa_gen_low, 1'b0};

  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_sum
      wire [4:0] total = cpa_raw[5*digit+:5] + {4'd0, cpa_carry[digit]};
      wire [3:0] fixed = total[3:0] - 4'd10;
      assign cpa_sum[4*digit+:4] = (total >= 5'd10) ? fixed : total[3:0];
    end
  endgenerate

endmodule
