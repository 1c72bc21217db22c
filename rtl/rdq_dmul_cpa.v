// ============================================================================
// rdq_dmul_cpa.v : BCD carry-propagate adder with Kogge-Stone carries
// ============================================================================
module rdq_dmul_cpa (
    cpa_a,
    cpa_b,
    cpa_sum,
    cpa_cout
);

  // ---------------------------------------------------------------------------
  // Size
  // ---------------------------------------------------------------------------
  // Both inputs hold BCD digits 0 to 9 in every position.
  parameter integer DIGITS = 35;

  localparam integer CPA_DIG_BITS = 4;
  localparam integer CPA_W = CPA_DIG_BITS * DIGITS;
  localparam integer CPA_LEVELS = $clog2(DIGITS);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire [CPA_W-1:0] cpa_a;
  input wire [CPA_W-1:0] cpa_b;
  output wire [CPA_W-1:0] cpa_sum;
  output wire cpa_cout;

  genvar digit;
  genvar level;

  // ---------------------------------------------------------------------------
  // Digit sums, generate and propagate
  // ---------------------------------------------------------------------------
  wire [ CPA_W-1:0] cpa_raw_low;
  wire [DIGITS-1:0] cpa_gen;
  wire [DIGITS-1:0] cpa_prop;

  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_digit
      wire [CPA_DIG_BITS:0] raw = {1'b0, cpa_a[digit*CPA_DIG_BITS+:CPA_DIG_BITS]} +
          {1'b0, cpa_b[digit*CPA_DIG_BITS+:CPA_DIG_BITS]};

      assign cpa_raw_low[digit*CPA_DIG_BITS+:CPA_DIG_BITS] = raw[CPA_DIG_BITS-1:0];
      assign cpa_gen[digit] = raw >= 5'd10;
      assign cpa_prop[digit] = raw == 5'd9;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Carry tree
  // ---------------------------------------------------------------------------
  // Row l holds G and P over the 2^l digits ending at each node.
  wire [DIGITS*(CPA_LEVELS+1)-1:0] cpa_gen_row;
  wire [DIGITS*(CPA_LEVELS+1)-1:0] cpa_prop_row;

  assign cpa_gen_row[0+:DIGITS]  = cpa_gen;
  assign cpa_prop_row[0+:DIGITS] = cpa_prop;

  generate
    for (level = 1; level <= CPA_LEVELS; level = level + 1) begin : g_level
      localparam integer DIST = 1 << (level - 1);

      for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_node
        wire gen_here = cpa_gen_row[(level-1)*DIGITS+digit];
        wire prop_here = cpa_prop_row[(level-1)*DIGITS+digit];

        if (digit >= DIST) begin : g_merge
          wire gen_low = cpa_gen_row[(level-1)*DIGITS+digit-DIST];
          wire prop_low = cpa_prop_row[(level-1)*DIGITS+digit-DIST];

          assign cpa_gen_row[level*DIGITS+digit]  = gen_here | (prop_here & gen_low);
          assign cpa_prop_row[level*DIGITS+digit] = prop_here & prop_low;
        end else begin : g_pass
          assign cpa_gen_row[level*DIGITS+digit]  = gen_here;
          assign cpa_prop_row[level*DIGITS+digit] = prop_here;
        end
      end
    end
  endgenerate

  wire [DIGITS-1:0] cpa_gen_all = cpa_gen_row[CPA_LEVELS*DIGITS+:DIGITS];
  wire [DIGITS-1:0] cpa_carry = {cpa_gen_all[DIGITS-2:0], 1'b0};

  assign cpa_cout = cpa_gen_all[DIGITS-1];

  // ---------------------------------------------------------------------------
  // Digit correction
  // ---------------------------------------------------------------------------
  // A digit that carries out takes +6 in its low four bits, which is -10.
  generate
    for (digit = 0; digit < DIGITS; digit = digit + 1) begin : g_fix
      wire [CPA_DIG_BITS-1:0] raw_low = cpa_raw_low[digit*CPA_DIG_BITS+:CPA_DIG_BITS];
      wire carry_in = cpa_carry[digit];
      wire carry_out = cpa_gen[digit] | (cpa_prop[digit] & carry_in);
      wire [CPA_DIG_BITS-1:0] total = raw_low + {3'b000, carry_in};

      assign cpa_sum[digit*CPA_DIG_BITS+:CPA_DIG_BITS] = carry_out ? total + 4'd6 : total;
    end
  endgenerate

endmodule
