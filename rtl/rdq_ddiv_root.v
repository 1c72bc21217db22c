// ============================================================================
// rdq_ddiv_root.v : one radix-10 square root digit step
// ============================================================================
module rdq_ddiv_root (
    root_rem_dig,
    root_rem_car,
    root_est,
    root_s,
    root_sm,
    root_count,
    root_rem_dig_next,
    root_rem_car_next,
    root_s_next,
    root_sm_next,
    root_digit_neg,
    root_digit,
    root_digit_m
);

  localparam integer RDIG = 37;
  localparam integer RW = 4 * RDIG;
  localparam integer QDIG = 36;
  localparam integer QW = 4 * QDIG;
  localparam integer NMULT = 9;
  localparam integer EST_W = 16;
  localparam integer LEAD_W = 20;
  localparam integer CNT_W = 6;

  // Remainder digit of the units place, window digit of the root's units
  localparam integer UNIT = 34;
  localparam integer ROOT_UNIT = 35;

  input wire [RW-5:0] root_rem_dig;
  input wire [RDIG-2:1] root_rem_car;
  input wire [EST_W-1:0] root_est;
  input wire [QW-1:0] root_s;
  input wire [QW-1:0] root_sm;
  input wire [CNT_W-1:0] root_count;
  output wire [RW-1:0] root_rem_dig_next;
  output wire [RDIG-1:1] root_rem_car_next;
  output wire [QW-1:0] root_s_next;
  output wire [QW-1:0] root_sm_next;
  output wire root_digit_neg;
  output wire [3:0] root_digit;
  output wire [3:0] root_digit_m;

  // ---------------------------------------------------------------------------
  // Digit place
  // ---------------------------------------------------------------------------
  // Step c writes root digit c, whose unit u sits at remainder digit
  // 34 - c. at[i] marks 10u at remainder digit i, and also the new digit at
  // window digit i.
  wire [RDIG-1:0] root_at;
  wire root_first = root_count == {{(CNT_W - 1) {1'b0}}, 1'b1};

  genvar i;
  generate
    for (i = 0; i < RDIG; i = i + 1) begin : g_at
      if (i <= ROOT_UNIT) begin : g_live
        localparam integer STEP = ROOT_UNIT - i;
        assign root_at[i] = root_count == STEP[CNT_W-1:0];
      end else begin : g_none
        assign root_at[i] = 1'b0;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Carry-free multiples of 2S
  // ---------------------------------------------------------------------------
  // Doubling carries at most one into a digit whose own double is even, so
  // every digit depends only on itself and the digit below.
  function automatic [RW-1:0] double_bcd;
    input [RW-1:0] value;
    integer d;
    reg [4:0] twice;
    reg carry;
    begin
      carry = 1'b0;
      for (d = 0; d < RDIG; d = d + 1) begin
        twice = {value[4*d+:4], 1'b0};
        if (twice >= 5'd10) begin
          double_bcd[4*d+:4] = twice[3:0] - 4'd10 + {3'd0, carry};
          carry = 1'b1;
        end else begin
          double_bcd[4*d+:4] = twice[3:0] + {3'd0, carry};
          carry = 1'b0;
        end
      end
    end
  endfunction

  // Root to the remainder's places. Window digit 0 is below the remainder
  // and is zero during a square root. S and SM are below 10, so digit 36 of
  // them and of 2SM is always zero and is left out of the multiples.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RW-1:0] root_s_r = {8'd0, root_s[QW-1:4]};
  wire [RW-1:0] root_sm_r = {8'd0, root_sm[QW-1:4]};
  wire [RW-1:0] root_two_sm = double_bcd(root_sm_r);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [RW-1:0] root_two_s = double_bcd(root_s_r);
  wire [RW-1:0] root_four_s = double_bcd(root_two_s);

  // 2SM + 10u is 2S - 10u. The lowest digit of 2SM is even, so the unit
  // goes in without a carry.
  wire [RW-5:0] root_two_smu;

  generate
    for (i = 0; i < RDIG - 1; i = i + 1) begin : g_smu
      assign root_two_smu[4*i+:4] = {root_two_sm[4*i+1+:3], root_two_sm[4*i] | root_at[i]};
    end
  endgenerate

  // Ten times: S (5 x 2S), 2S (10 x 2S), SM and 2SM + 10u
  wire [RW-1:0] root_ten_s = {root_s_r[RW-5:0], 4'd0};
  wire [RW-1:0] root_twenty_s = {root_two_s[RW-5:0], 4'd0};
  wire [RW-1:0] root_ten_sm = {root_sm_r[RW-5:0], 4'd0};
  wire [RW-1:0] root_ten_smu = {root_two_smu, 4'd0};

  // ---------------------------------------------------------------------------
  // Thresholds
  // ---------------------------------------------------------------------------
  // The leading four digits of 2S give lead = floor(200 S). The digit is at
  // least k when 20 est >= (2k - 1) lead, plus 10 (2k^2 - 2k + 1) in the
  // first step only, where the s^2 term is too large to leave out.
  wire [3:0] root_lead3 = root_two_s[4*(UNIT+1)+:4];
  wire [3:0] root_lead2 = root_two_s[4*UNIT+:4];
  wire [3:0] root_lead1 = root_two_s[4*(UNIT-1)+:4];
  wire [3:0] root_lead0 = root_two_s[4*(UNIT-2)+:4];

  wire [LEAD_W-1:0] root_lead = {4'd0, root_lead3, root_lead2, root_lead1, root_lead0};

  // BCD doubling and times five, each digit from itself and the one below
  function automatic [LEAD_W-1:0] double_lead;
    input [LEAD_W-1:0] value;
    integer d;
    reg [4:0] twice;
    reg carry;
    begin
      carry = 1'b0;
      for (d = 0; d < LEAD_W / 4; d = d + 1) begin
        twice = {value[4*d+:4], 1'b0};
        if (twice >= 5'd10) begin
          double_lead[4*d+:4] = twice[3:0] - 4'd10 + {3'd0, carry};
          carry = 1'b1;
        end else begin
          double_lead[4*d+:4] = twice[3:0] + {3'd0, carry};
          carry = 1'b0;
        end
      end
    end
  endfunction

  function automatic [LEAD_W-1:0] five_lead;
    input [LEAD_W-1:0] value;
    integer d;
    reg [2:0] half_below;
    begin
      for (d = 0; d < LEAD_W / 4; d = d + 1) begin
        half_below = (d == 0) ? 3'd0 : value[4*d-3+:3];
        five_lead[4*d+:4] = (value[4*d] ? 4'd5 : 4'd0) + {1'b0, half_below};
      end
    end
  endfunction

  // Multiples of lead by code 0 to 6: 0, 1, 2, 5, 8, 10 and 16
  wire [LEAD_W-1:0] root_lead2x = double_lead(root_lead);
  wire [LEAD_W-1:0] root_lead4x = double_lead(root_lead2x);
  wire [LEAD_W-1:0] root_lead8x = double_lead(root_lead4x);
  wire [LEAD_W-1:0] root_lead16x = double_lead(root_lead8x);
  wire [LEAD_W-1:0] root_lead5x = five_lead(root_lead);
  wire [LEAD_W-1:0] root_lead10x = {root_lead[LEAD_W-5:0], 4'd0};
  wire [7*LEAD_W-1:0] root_lead_all = {
    root_lead16x, root_lead10x, root_lead8x, root_lead5x, root_lead2x, root_lead, {LEAD_W{1'b0}}
  };

  // The estimate in BCD, 20 est for one below 5000 and 2 (9999 - est) + 1
  // for one above
  wire root_est_neg = root_est[EST_W-1-:4] >= 4'd5;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LEAD_W-1:0] root_est2x = double_lead({4'd0, root_est});
  wire [LEAD_W-1:0] root_nines2x = double_lead({4'd0, 16'h9999 - root_est});
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LEAD_W-1:0] root_est20 = {root_est2x[EST_W-1:0], 4'd0};
  wire [EST_W-1:0] root_nines_odd = {root_nines2x[EST_W-1:1], 1'b1};

  function automatic [LEAD_W-1:0] to_bcd;
    input integer value;
    integer d;
    integer rest;
    /* verilator lint_off UNUSEDSIGNAL */
    integer digit;
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      rest = value;
      for (d = 0; d < LEAD_W / 4; d = d + 1) begin
        digit = rest % 10;
        to_bcd[4*d+:4] = digit[3:0];
        rest = rest / 10;
      end
    end
  endfunction

  // (2k - 1) lead is the sum of the two multiples coded in PART_A and
  // PART_B. Against a negative estimate, 20 est >= -(2k - 1) lead holds
  // exactly when floor((2k - 1) lead / 10) > 2 (9999 - est) + 1.
  localparam [3*NMULT-1:0] PART_A = {3'd6, 3'd5, 3'd4, 3'd5, 3'd4, 3'd3, 3'd3, 3'd2, 3'd1};
  localparam [3*NMULT-1:0] PART_B = {3'd1, 3'd3, 3'd3, 3'd1, 3'd1, 3'd2, 3'd0, 3'd1, 3'd0};

  // ge_pos[k] says s >= k and ge_neg[n] says s >= -n
  wire [  NMULT:1] root_ge_pos;
  wire [NMULT-1:0] root_ge_neg;

  genvar k;
  generate
    for (k = 1; k <= NMULT; k = k + 1) begin : g_cmp
      localparam integer FIRST_VALUE = 10 * (2 * k * k - 2 * k + 1);
      localparam [2:0] CODE_A = PART_A[3*(k-1)+:3];
      localparam [2:0] CODE_B = PART_B[3*(k-1)+:3];
      wire [LEAD_W-1:0] times;

      rdq_ddiv_cpa #(
          .DIGITS(LEAD_W / 4)
      ) u_times (
          .cpa_a  (root_lead_all[CODE_A*LEAD_W+:LEAD_W]),
          .cpa_b  (root_lead_all[CODE_B*LEAD_W+:LEAD_W]),
          .cpa_sum(times)
      );

      // S is its first digit alone in the first step, so lead is 200 times
      // that digit, and the threshold of the first step is looked up from
      // it instead of added after the multiples.
      reg [LEAD_W-1:0] times_first;
      integer f;

      always @(*) begin
        times_first = {LEAD_W{1'b0}};
        for (f = 0; f < 10; f = f + 1) begin
          if (root_s[QW-1-:4] == f[3:0]) begin
            times_first = to_bcd((2 * k - 1) * 200 * f + FIRST_VALUE);
          end
        end
      end

      wire [LEAD_W-1:0] thr_pos = root_first ? times_first : times;
      assign root_ge_pos[k]   = ~root_est_neg & (root_est20 >= thr_pos);
      assign root_ge_neg[k-1] = ~root_est_neg | (times[LEAD_W-1:4] > root_nines_odd);
    end
  endgenerate

  // One-hot magnitude
  wire [NMULT:1] root_mag;
  wire root_neg = ~root_ge_neg[0];
  wire root_pos = root_ge_pos[1];

  generate
    for (k = 1; k <= NMULT; k = k + 1) begin : g_mag
      wire sel_pos = (k == NMULT) ? root_ge_pos[k] : root_ge_pos[k] & ~root_ge_pos[k+1];
      wire sel_neg;
      if (k == NMULT) begin : g_last
        assign sel_neg = ~root_ge_neg[NMULT-1];
      end else begin : g_mid
        assign sel_neg = root_ge_neg[k] & ~root_ge_neg[k-1];
      end
      assign root_mag[k] = sel_pos | sel_neg;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Digit split
  // ---------------------------------------------------------------------------
  // |s| x 2S = a x (10 S) + b x 2S with a in 0..2 and b in -2..2
  wire root_a0 = root_mag[1] | root_mag[2];
  wire root_a1 = root_mag[3] | root_mag[4] | root_mag[5] | root_mag[6] | root_mag[7];
  wire root_a2 = root_mag[8] | root_mag[9];
  wire root_b_one = root_mag[1] | root_mag[4] | root_mag[6] | root_mag[9];
  wire root_b_two = root_mag[2] | root_mag[3] | root_mag[7] | root_mag[8];
  wire root_b_plus = root_mag[1] | root_mag[2] | root_mag[6] | root_mag[7];
  wire root_b_minus = root_mag[3] | root_mag[4] | root_mag[8] | root_mag[9];

  // s^2, and 100 - s^2 for a negative digit with a of 1 or 2
  wire [4*NMULT-1:0] root_sq_tens_all;
  wire [4*NMULT-1:0] root_sq_units_all;
  wire [4*NMULT-1:0] root_cp_tens_all;
  wire [4*NMULT-1:0] root_cp_units_all;
  wire [4*NMULT-1:0] root_k_all;

  generate
    for (k = 1; k <= NMULT; k = k + 1) begin : g_square
      localparam integer SQ_VALUE = k * k;
      localparam integer CP_VALUE = 100 - k * k;
      localparam integer SQ_TENS = SQ_VALUE / 10;
      localparam integer SQ_UNITS = SQ_VALUE % 10;
      localparam integer CP_TENS = CP_VALUE / 10;
      localparam integer CP_UNITS = CP_VALUE % 10;
      wire [3:0] hit = {4{root_mag[k]}};
      assign root_sq_tens_all[4*(k-1)+:4]  = hit & SQ_TENS[3:0];
      assign root_sq_units_all[4*(k-1)+:4] = hit & SQ_UNITS[3:0];
      assign root_cp_tens_all[4*(k-1)+:4]  = hit & CP_TENS[3:0];
      assign root_cp_units_all[4*(k-1)+:4] = hit & CP_UNITS[3:0];
      assign root_k_all[4*(k-1)+:4]        = hit & k[3:0];
    end
  endgenerate

  reg [3:0] root_sq_tens;
  reg [3:0] root_sq_units;
  reg [3:0] root_cp_tens;
  reg [3:0] root_cp_units;
  reg [3:0] root_k;
  integer n;

  always @(*) begin
    root_sq_tens  = 4'd0;
    root_sq_units = 4'd0;
    root_cp_tens  = 4'd0;
    root_cp_units = 4'd0;
    root_k        = 4'd0;
    for (n = 0; n < NMULT; n = n + 1) begin
      root_sq_tens  = root_sq_tens | root_sq_tens_all[4*n+:4];
      root_sq_units = root_sq_units | root_sq_units_all[4*n+:4];
      root_cp_tens  = root_cp_tens | root_cp_tens_all[4*n+:4];
      root_cp_units = root_cp_units | root_cp_units_all[4*n+:4];
      root_k        = root_k | root_k_all[4*n+:4];
    end
  end

  // ---------------------------------------------------------------------------
  // Remainder operands
  // ---------------------------------------------------------------------------
  // The remainder takes -s x 2S - s^2 u as two carry-free operands.
  // first: -(a x 10S + s^2 u) for s > 0 or a = 0, a x 10S - s^2 u for s < 0,
  // where a x 10S - 100u is 10 SM or 10 (2SM + 10u).
  // second: -sign(s) b x 2S.
  // A negative operand enters as its nines' complement with a carry into
  // digit 0, which the shift leaves free in both rows.
  wire root_cmp1 = root_pos | (root_neg & root_a0);
  wire root_cmp2 = (root_pos & root_b_plus) | (root_neg & root_b_minus);

  wire [RW-1:0] root_base_pos = ({RW{root_a1}} & root_ten_s) | ({RW{root_a2}} & root_twenty_s);
  wire [RW-1:0] root_base_neg = ({RW{root_a1}} & root_ten_sm) | ({RW{root_a2}} & root_ten_smu);
  wire [RW-1:0] root_b_mult = ({RW{root_b_one}} & root_two_s) | ({RW{root_b_two}} & root_four_s);

  wire [RW-1:0] root_op1;
  wire [RW-1:0] root_op2;

  generate
    for (i = 0; i < RDIG; i = i + 1) begin : g_ops
      wire tens_here = root_at[i];
      wire units_here;
      if (i + 1 < RDIG) begin : g_units
        assign units_here = root_at[i+1];
      end else begin : g_units_top
        assign units_here = 1'b0;
      end
      wire [3:0] sq_digit = ({4{tens_here}} & root_sq_tens) | ({4{units_here}} & root_sq_units);
      wire [3:0] cp_digit = ({4{tens_here}} & root_cp_tens) | ({4{units_here}} & root_cp_units);
      wire [3:0] pos_digit = root_base_pos[4*i+:4] | sq_digit;
      wire [3:0] neg_digit = root_base_neg[4*i+:4] | cp_digit;
      wire [3:0] b_digit = root_b_mult[4*i+:4];
      assign root_op1[4*i+:4] = root_cmp1 ? 4'd9 - pos_digit : (root_neg ? neg_digit : 4'd0);
      assign root_op2[4*i+:4] = root_cmp2 ? 4'd9 - b_digit : b_digit;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Remainder update
  // ---------------------------------------------------------------------------
  // Two rows of digit adders. Each digit sum is at most 9 + 1 + 9 and its
  // carry goes to the next digit of the following row, so nothing ripples.
  wire [  RW-1:0] root_row1;
  wire [RDIG-1:0] root_car1;

  // The second operand's carry-in takes the free carry into digit 0
  assign root_car1[0] = root_cmp2;

  generate
    for (i = 0; i < RDIG; i = i + 1) begin : g_rows
      wire [3:0] shifted = (i == 0) ? 4'd0 : root_rem_dig[4*(i-1)+:4];
      wire carry_in;
      if (i == 0) begin : g_c0
        assign carry_in = root_cmp1;
      end else if (i == 1) begin : g_c1
        assign carry_in = 1'b0;
      end else begin : g_cn
        assign carry_in = root_rem_car[i-1];
      end

      wire [4:0] first_sum = {1'b0, shifted} + {1'b0, root_op1[4*i+:4]} + {4'd0, carry_in};
      wire first_wrap = first_sum >= 5'd10;
      wire [3:0] first_fixed = first_sum[3:0] - 4'd10;
      assign root_row1[4*i+:4] = first_wrap ? first_fixed : first_sum[3:0];

      wire [4:0] second_sum = {1'b0, root_row1[4*i+:4]} + {1'b0, root_op2[4*i+:4]} +
          {4'd0, root_car1[i]};
      wire second_wrap = second_sum >= 5'd10;
      wire [3:0] second_fixed = second_sum[3:0] - 4'd10;
      assign root_rem_dig_next[4*i+:4] = second_wrap ? second_fixed : second_sum[3:0];

      // Carries out of digit 36 leave the remainder, held modulo 1000
      if (i < RDIG - 1) begin : g_cout
        assign root_car1[i+1] = first_wrap;
        assign root_rem_car_next[i+1] = second_wrap;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // On-the-fly conversion
  // ---------------------------------------------------------------------------
  // S takes its new digit in place, from S or from SM for a negative digit.
  // SM is S less one unit of the new digit.
  wire [3:0] root_sd = root_neg ? 4'd10 - root_k : root_k;
  wire [3:0] root_smd = root_pos ? root_k - 4'd1 : 4'd9 - root_k;
  wire [QW-1:0] root_s_base = root_neg ? root_sm : root_s;

  assign root_digit_neg = root_neg;
  assign root_digit     = root_sd;
  assign root_digit_m   = root_smd;
  wire [QW-1:0] root_sm_base = root_pos ? root_s : root_sm;

  generate
    for (i = 0; i < QDIG; i = i + 1) begin : g_otf
      assign root_s_next[4*i+:4]  = root_at[i] ? root_sd : root_s_base[4*i+:4];
      assign root_sm_next[4*i+:4] = root_at[i] ? root_smd : root_sm_base[4*i+:4];
    end
  endgenerate

endmodule
