// ============================================================================
// rdq_ddiv_mult.v : divisor multiples and digit selection thresholds
// ============================================================================
module rdq_ddiv_mult (
    mult_div,
    mult_all,
    mult_thr_pos,
    mult_thr_neg
);

  localparam integer DIG = 34;
  localparam integer MDIG = DIG + 1;
  localparam integer MW = 4 * MDIG;
  localparam integer NMULT = 9;
  localparam integer EST_W = 16;
  localparam integer THR_W = EST_W + 1;

  input wire [4*DIG-1:0] mult_div;
  output wire [NMULT*MW-1:0] mult_all;
  output wire [NMULT*THR_W-1:0] mult_thr_pos;
  output wire [(NMULT-1)*EST_W-1:0] mult_thr_neg;

  // ---------------------------------------------------------------------------
  // Digit-local multiples
  // ---------------------------------------------------------------------------
  // Doubling and multiplying by five carry at most one into the next digit,
  // and that digit's own part has room for it, so neither needs a carry chain.
  wire [MW-1:0] mult_m1 = {4'd0, mult_div};
  wire [MW-1:0] mult_m2;
  wire [MW-1:0] mult_m3;
  wire [MW-1:0] mult_m4;
  wire [MW-1:0] mult_m5;
  wire [MW-1:0] mult_m6;
  wire [MW-1:0] mult_m7;
  wire [MW-1:0] mult_m8;
  wire [MW-1:0] mult_m9;

  function automatic [MW-1:0] double_bcd;
    input [MW-1:0] value;
    integer i;
    reg [4:0] twice;
    reg carry;
    begin
      carry = 1'b0;
      for (i = 0; i < MDIG; i = i + 1) begin
        twice = {value[4*i+:4], 1'b0};
        if (twice >= 5'd10) begin
          double_bcd[4*i+:4] = twice[3:0] - 4'd10 + {3'd0, carry};
          carry = 1'b1;
        end else begin
          double_bcd[4*i+:4] = twice[3:0] + {3'd0, carry};
          carry = 1'b0;
        end
      end
    end
  endfunction

  function automatic [MW-1:0] times_five_bcd;
    input [MW-1:0] value;
    integer i;
    reg [2:0] half_below;
    begin
      for (i = 0; i < MDIG; i = i + 1) begin
        half_below = (i == 0) ? 3'd0 : value[4*i-3+:3];
        times_five_bcd[4*i+:4] = (value[4*i] ? 4'd5 : 4'd0) + {1'b0, half_below};
      end
    end
  endfunction

  assign mult_m2 = double_bcd(mult_m1);
  assign mult_m4 = double_bcd(mult_m2);
  assign mult_m8 = double_bcd(mult_m4);
  assign mult_m5 = times_five_bcd(mult_m1);
  assign mult_m6 = double_bcd(mult_m3);

  // ---------------------------------------------------------------------------
  // Multiples that need a carry chain
  // ---------------------------------------------------------------------------
  rdq_ddiv_cpa #(
      .DIGITS(MDIG)
  ) u_cpa3 (
      .cpa_a  (mult_m2),
      .cpa_b  (mult_m1),
      .cpa_sum(mult_m3)
  );

  rdq_ddiv_cpa #(
      .DIGITS(MDIG)
  ) u_cpa7 (
      .cpa_a  (mult_m5),
      .cpa_b  (mult_m2),
      .cpa_sum(mult_m7)
  );

  rdq_ddiv_cpa #(
      .DIGITS(MDIG)
  ) u_cpa9 (
      .cpa_a  (mult_m8),
      .cpa_b  (mult_m1),
      .cpa_sum(mult_m9)
  );

  assign mult_all = {
    mult_m9, mult_m8, mult_m7, mult_m6, mult_m5, mult_m4, mult_m3, mult_m2, mult_m1
  };

  // ---------------------------------------------------------------------------
  // Thresholds
  // ---------------------------------------------------------------------------
  // In tenths, with t = k x divisor truncated to one fraction digit: t - 2
  // for +k and -t - 3 for -k. The divisor lies in [1, 10) and the remainder
  // estimate is low by less than 0.2, which leaves both bounds of every
  // selection interval met with room to spare.
  // Both are kept in BCD modulo 10^4, as the estimate is. t - 2 carries its
  // sign above the digits, and -t - 3 is 9997 - t, formed as the nines'
  // complement of t less two.
  function automatic [EST_W:0] minus_two_bcd;
    input [EST_W-1:0] value;
    integer i;
    reg [3:0] digit;
    reg [3:0] take;
    reg borrow;
    begin
      borrow = 1'b0;
      for (i = 0; i < EST_W / 4; i = i + 1) begin
        digit = value[4*i+:4];
        take  = (i == 0) ? 4'd2 : {3'd0, borrow};
        if (digit < take) begin
          minus_two_bcd[4*i+:4] = digit + 4'd10 - take;
          borrow = 1'b1;
        end else begin
          minus_two_bcd[4*i+:4] = digit - take;
          borrow = 1'b0;
        end
      end
      minus_two_bcd[EST_W] = borrow;
    end
  endfunction

  genvar k;
  generate
    for (k = 1; k <= NMULT; k = k + 1) begin : g_thr
      wire [11:0] tenths = mult_all[k*MW-1-:12];
      assign mult_thr_pos[(k-1)*THR_W+:THR_W] = minus_two_bcd({4'd0, tenths});
      if (k < NMULT) begin : g_neg
        wire [EST_W-1:0] nines = {4'd9, 12'h999 - tenths};
        /* verilator lint_off UNUSEDSIGNAL */
        wire [  EST_W:0] below = minus_two_bcd(nines);
        /* verilator lint_on UNUSEDSIGNAL */
        assign mult_thr_neg[(k-1)*EST_W+:EST_W] = below[EST_W-1:0];
      end
    end
  endgenerate

endmodule
