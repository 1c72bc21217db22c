// ============================================================================
// rdq_bmul_cres.v : modulo 3 check of the decimal integer conversions
// ============================================================================
module rdq_bmul_cres (
    clk,
    rst_n,
    iss_flush,
    cres_start_e2,
    cres_to_dec_e2,
    cres_neg_e2,
    cres_host_e2,
    cres_coef_e2,
    cres_shift_e2,
    cres_step,
    cres_done,
    cres_to_dec,
    cres_bcd,
    cres_acc,
    cres_mag,
    cres_fail_e6
);
  `include "rdq_defs.vh"

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam integer CRES_INT_W = 80;
  localparam integer CRES_ACC_W = 67;
  localparam integer CRES_MAG_W = 55;
  localparam integer CRES_TREE_W = 128;

  // The integer digits of a decimal source are the coefficient digits i
  // with 35 - shift <= i <= 54 - shift
  localparam integer CRES_COEF_DIG = RDQ_DIG34;
  localparam integer CRES_FRAC_DIG = 35;
  localparam integer CRES_INT_DIG = 20;
  localparam integer CRES_SHIFT_W = 6;
  localparam integer CRES_SHIFTS = 1 << CRES_SHIFT_W;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire iss_flush;

  input wire cres_start_e2;
  input wire cres_to_dec_e2;
  input wire cres_neg_e2;
  input wire [RDQ_HOST_W-1:0] cres_host_e2;
  input wire [RDQ_COEF_W-1:0] cres_coef_e2;
  input wire [CRES_SHIFT_W-1:0] cres_shift_e2;

  input wire cres_step;
  input wire cres_done;
  input wire cres_to_dec;
  input wire [CRES_INT_W-1:0] cres_bcd;
  input wire [CRES_ACC_W-1:0] cres_acc;
  input wire [CRES_MAG_W-1:0] cres_mag;

  output reg cres_fail_e6;

  // ===========================================================================
  // Modulo 3 arithmetic
  // ===========================================================================
  // Every bit pair weighs 1 modulo 3, in binary (4 = 1) and in BCD (4 = 1
  // inside a digit, 10 = 1 between digits), so one tree of pair residues
  // serves every field of the check. It is far shallower than the shared
  // modulo 9 and 15 generator, of which the check needs only modulo 3.
  function automatic [1:0] mod3_add;
    input [1:0] a;
    input [1:0] b;
    reg [2:0] sum;
    begin
      sum = {1'b0, a} + {1'b0, b};
      mod3_add = (sum >= 3'd3) ? sum[1:0] - 2'd3 : sum[1:0];
    end
  endfunction

  function automatic [1:0] mod3_sub;
    input [1:0] a;
    input [1:0] b;
    begin
      mod3_sub = mod3_add(a, {b[0], b[1]});
    end
  endfunction

  function automatic [1:0] mod3_pair;
    input [1:0] pair;
    begin
      mod3_pair = (pair == 2'd3) ? 2'd0 : pair;
    end
  endfunction

  function automatic [1:0] mod3_tree;
    input [CRES_TREE_W-1:0] value;
    reg [CRES_TREE_W-1:0] node;
    integer count;
    integer pair;
    begin
      node = {CRES_TREE_W{1'b0}};
      for (pair = 0; pair < CRES_TREE_W / 2; pair = pair + 1) begin
        node[2*pair+:2] = mod3_pair(value[2*pair+:2]);
      end
      for (count = CRES_TREE_W / 4; count >= 1; count = count / 2) begin
        for (pair = 0; pair < count; pair = pair + 1) begin
          node[2*pair+:2] = mod3_add(node[4*pair+:2], node[4*pair+2+:2]);
        end
      end
      mod3_tree = node[1:0];
    end
  endfunction

  // ===========================================================================
  // E2: source residue
  // ===========================================================================
  // An integer source is converted as its magnitude, 2^64 - host when it is
  // negative, and 2^64 is 1 modulo 3.
  wire [1:0] cres_host_mod3 = mod3_tree({{(CRES_TREE_W - RDQ_HOST_W) {1'b0}}, cres_host_e2});
  wire [1:0] cres_mag_mod3 = cres_neg_e2 ? mod3_sub(2'd1, cres_host_mod3) : cres_host_mod3;

  // ---------------------------------------------------------------------------
  // Decimal source
  // ---------------------------------------------------------------------------
  // The source is the integer digits of the shifted coefficient. Their
  // residue is the difference of two prefix residues of the coefficient,
  // which are ready before the shift, so the shift only picks two of them
  // and does not wait on the digit shifter.
  reg [2*CRES_COEF_DIG-1:0] cres_prefix;
  integer span;
  integer dig;

  always @(*) begin
    for (dig = 0; dig < CRES_COEF_DIG; dig = dig + 1) begin
      cres_prefix[2*dig+:2] =
          mod3_add(mod3_pair(cres_coef_e2[4*dig+:2]), mod3_pair(cres_coef_e2[4*dig+2+:2]));
    end
    for (span = 1; span < CRES_COEF_DIG; span = span * 2) begin
      for (dig = CRES_COEF_DIG - 1; dig >= span; dig = dig - 1) begin
        cres_prefix[2*dig+:2] = mod3_add(cres_prefix[2*dig+:2], cres_prefix[2*(dig-span)+:2]);
      end
    end
  end

  // Residue of digits 0 to top, 0 when top is negative
  function automatic [1:0] prefix_at;
    input [2*CRES_COEF_DIG-1:0] prefix;
    input integer top;
    begin
      if (top < 0) begin
        prefix_at = 2'd0;
      end else if (top >= CRES_COEF_DIG) begin
        prefix_at = prefix[2*CRES_COEF_DIG-1-:2];
      end else begin
        prefix_at = prefix[2*top+:2];
      end
    end
  endfunction

  reg [2*CRES_SHIFTS-1:0] cres_upper_tab;
  reg [2*CRES_SHIFTS-1:0] cres_lower_tab;
  integer shift;

  always @(*) begin
    for (shift = 0; shift < CRES_SHIFTS; shift = shift + 1) begin
      cres_upper_tab[2*shift+:2] = prefix_at(cres_prefix, CRES_FRAC_DIG + CRES_INT_DIG - 1 - shift);
      cres_lower_tab[2*shift+:2] = prefix_at(cres_prefix, CRES_FRAC_DIG - 1 - shift);
    end
  end

  wire [1:0] cres_upper = cres_upper_tab[{cres_shift_e2, 1'b0}+:2];
  wire [1:0] cres_lower = cres_lower_tab[{cres_shift_e2, 1'b0}+:2];
  wire [1:0] cres_digits_mod3 = mod3_sub(cres_upper, cres_lower);

  // ===========================================================================
  // Expected residue, every cycle the converter holds data
  // ===========================================================================
  // BCD to binary keeps acc + digits still to come equal to the source, as
  // 10^4 is 1 modulo 3. Binary to BCD after s steps holds the top bits of
  // the magnitude as BCD and the rest in mag, moved up by 11s bits, and
  // 2^11 is -1 modulo 3, so mag - bcd is (-1)^s times the source.
  reg [1:0] cres_expect;
  reg cres_active;
  reg cres_tail;

  wire cres_live = (cres_active & (cres_step | cres_done)) | cres_tail;

  always @(posedge clk) begin
    if (cres_start_e2) begin
      cres_expect <= cres_to_dec_e2 ? cres_mag_mod3 : cres_digits_mod3;
    end else if (cres_active & cres_step & cres_to_dec) begin
      cres_expect <= mod3_sub(2'd0, cres_expect);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cres_active <= 1'b0;
    end else if (iss_flush | cres_done) begin
      cres_active <= 1'b0;
    end else if (cres_start_e2) begin
      cres_active <= 1'b1;
    end
  end

  // The flops still hold the conversion in the cycle after done, because
  // the next conversion loads them at the end of its E2, so they are read
  // once more then, as before.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cres_tail <= 1'b0;
    end else begin
      cres_tail <= cres_done & cres_active & ~iss_flush;
    end
  end

  // ===========================================================================
  // Stage 1: converter residue
  // ===========================================================================
  // Checking each cycle, and not only the finished result, is needed
  // because a flip can be carried out of the top of bcd or acc by the
  // later steps, or wrap a digit in the add of 3, and both can cancel it
  // modulo 3.
  wire [1:0] cres_bcd_mod3 = mod3_tree({{(CRES_TREE_W - CRES_INT_W) {1'b0}}, cres_bcd});
  wire [1:0] cres_acc_mod3 = mod3_tree({{(CRES_TREE_W - CRES_ACC_W) {1'b0}}, cres_acc});
  wire [1:0] cres_held_mod3 = mod3_tree({{(CRES_TREE_W - CRES_MAG_W) {1'b0}}, cres_mag});

  reg [1:0] cres_result_s2;
  reg [1:0] cres_source_s2;
  reg cres_first_s2;
  reg cres_first;
  reg cres_s2_live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cres_first <= 1'b0;
    end else begin
      cres_first <= cres_start_e2;
    end
  end

  always @(posedge clk) begin
    if (cres_live) begin
      cres_result_s2 <= cres_to_dec ? mod3_sub(cres_held_mod3, cres_bcd_mod3) :
          mod3_add(cres_acc_mod3, cres_bcd_mod3);
      cres_source_s2 <= cres_expect;
      cres_first_s2  <= cres_first;
    end
  end

  // ===========================================================================
  // Stage 2: compare, gathered until the report
  // ===========================================================================
  // The first compare of a conversion overwrites, so the result of the
  // conversion before it stays until its report.
  reg cres_s2_last;
  reg cres_bad;

  wire cres_bad_now = (cres_result_s2 != cres_source_s2) | (cres_bad & ~cres_first_s2);

  always @(posedge clk) begin
    if (cres_s2_live) begin
      cres_bad <= cres_bad_now;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cres_s2_live <= 1'b0;
      cres_s2_last <= 1'b0;
      cres_fail_e6 <= 1'b0;
    end else if (iss_flush) begin
      cres_s2_live <= 1'b0;
      cres_s2_last <= 1'b0;
      cres_fail_e6 <= 1'b0;
    end else begin
      cres_s2_live <= cres_live;
      cres_s2_last <= cres_tail;
      cres_fail_e6 <= cres_s2_last & cres_bad_now;
    end
  end

endmodule
