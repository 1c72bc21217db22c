// ============================================================================
// rdq_bmul_xcv_prod.v : conversion product, exact-run test and windows
// ============================================================================
module rdq_bmul_xcv_prod (
    clk,
    prod_iter,
    prod_last,
    prod_low_in,
    prod_high_in,
    prod_mask_load,
    prod_mask_top,
    prod_align,
    prod_fine,
    prod_d32,
    prod_d64,
    prod_win_load,
    prod_b64,
    prod_y,
    prod_win,
    prod_zeros,
    prod_ones,
    prod_top2,
    prod_low_held,
    prod_high_held
);
  `include "rdq_defs.vh"
  `include "rdq_xcv.vh"

  // ---------------------------------------------------------------------------
  // Widths and places
  // ---------------------------------------------------------------------------
  // The product T of the 113-bit multiplicand and the 414 multiplier bits is
  // kept from bit 262 to its top, 515. Index i below is product bit 262 + i.
  localparam integer PROD_STEP = 18;
  localparam integer PROD_HIGH_W = 102;
  localparam integer PROD_LOW_W = 152;
  localparam integer PROD_W = PROD_HIGH_W + PROD_LOW_W;
  localparam integer PROD_POS_W = 8;
  localparam integer PROD_FINE_W = 3;

  // Run test field: up to bit 491, the highest midpoint or fraction bit
  localparam integer PROD_RUN_W = 230;

  // Integer of y: lowest bit at 397, 457 or 487 plus fine, 118 bits, one
  // more after a run of ones
  localparam integer PROD_FINE_MAX = 5;
  localparam integer PROD_SLICE_W = RDQ_XCV_INT_W + PROD_FINE_MAX;
  localparam integer PROD_FINE_COPIES = 3;
  localparam integer PROD_INC_ROWS = 8;
  localparam integer PROD_PART_W = (PROD_SLICE_W + PROD_FINE_COPIES - 1) / PROD_FINE_COPIES;
  localparam integer PROD_Y34 = 135;
  localparam integer PROD_Y16 = 195;
  localparam integer PROD_Y7 = 225;

  // Binary windows: binary128 at bit 371 + top, binary64 at 431 + top with
  // its 84 bits at the bottom of the window
  localparam integer PROD_B64_W = 84;
  localparam integer PROD_WIN128 = 109;
  localparam integer PROD_WIN64 = 169;
  localparam integer PROD_MID128 = 138;
  localparam integer PROD_MID64 = 198;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire prod_iter;
  input wire prod_last;
  input wire [PROD_STEP-1:0] prod_low_in;
  input wire [PROD_HIGH_W-1:0] prod_high_in;
  input wire prod_mask_load;
  input wire [PROD_POS_W-1:0] prod_mask_top;
  input wire prod_align;
  input wire [PROD_FINE_W-1:0] prod_fine;
  input wire prod_d32;
  input wire prod_d64;
  input wire prod_win_load;
  input wire prod_b64;

  output reg [RDQ_XCV_INT_W-1:0] prod_y;
  output reg [RDQ_WIN_W-1:0] prod_win;
  output reg prod_zeros;
  output reg prod_ones;
  output reg prod_top2;

  // Flops that the residue check reads
  output wire [PROD_LOW_W-1:0] prod_low_held;
  output wire [PROD_HIGH_W-1:0] prod_high_held;

  genvar bit_index;
  genvar part;
  genvar level;

  // ===========================================================================
  // Product
  // ===========================================================================
  // The array retires 18 resolved bits a cycle. The last eight and a half
  // chunks are kept, and the resolved high part joins them after the last
  // iteration.
  reg [ PROD_LOW_W-1:0] prod_low;
  reg [PROD_HIGH_W-1:0] prod_high;

  always @(posedge clk) begin
    if (prod_iter) begin
      prod_low <= {prod_low_in, prod_low[PROD_LOW_W-1:PROD_STEP]};
    end
    if (prod_last) begin
      prod_high <= prod_high_in;
    end
  end

  wire [PROD_W-1:0] prod_t = {prod_high, prod_low};

  assign prod_low_held  = prod_low;
  assign prod_high_held = prod_high;

  // ===========================================================================
  // Exact-run test
  // ===========================================================================
  // The field runs from the midpoint or fraction bit below the kept part
  // down to bit 262. Its mask is a thermometer set long before the test.
  reg [PROD_RUN_W-1:0] prod_mask;

  generate
    for (bit_index = 0; bit_index < PROD_RUN_W; bit_index = bit_index + 1) begin : g_mask
      localparam [PROD_POS_W-1:0] POS = bit_index[PROD_POS_W-1:0];

      always @(posedge clk) begin
        if (prod_mask_load) begin
          prod_mask[bit_index] <= POS < prod_mask_top;
        end
      end
    end
  endgenerate

  wire prod_run_zeros = &(~prod_t[PROD_RUN_W-1:0] | ~prod_mask);
  wire prod_run_ones = &(prod_t[PROD_RUN_W-1:0] | ~prod_mask);

  // A decimal to binary product can lead one or two bits above 513, which
  // moves its midpoint bit up by as much.
  wire prod_lead2 = prod_t[PROD_W-1] | prod_t[PROD_W-2];
  wire prod_lead3 = prod_t[PROD_W-1];
  wire [1:0] prod_mid_bits = prod_b64 ? prod_t[PROD_MID64+:2] : prod_t[PROD_MID128+:2];
  wire [1:0] prod_mid_used = {prod_lead3, prod_lead2};
  wire prod_mid_zeros = ~|(prod_mid_bits & prod_mid_used);
  wire prod_mid_ones = &(prod_mid_bits | ~prod_mid_used);

  // ===========================================================================
  // Integer of y
  // ===========================================================================
  // The integer stays below 2^118, so the bits above it and the product
  // top are zero.
  wire [PROD_SLICE_W-1:0] prod_slice34 = {
    {(PROD_Y34 + PROD_SLICE_W - PROD_W) {1'b0}}, prod_t[PROD_W-1:PROD_Y34]
  };
  wire [PROD_SLICE_W-1:0] prod_slice16 = {
    {(PROD_Y16 + PROD_SLICE_W - PROD_W) {1'b0}}, prod_t[PROD_W-1:PROD_Y16]
  };
  wire [PROD_SLICE_W-1:0] prod_slice7 = {
    {(PROD_Y7 + PROD_SLICE_W - PROD_W) {1'b0}}, prod_t[PROD_W-1:PROD_Y7]
  };
  wire [PROD_SLICE_W-1:0] prod_slice = prod_d32 ? prod_slice7 : prod_d64 ? prod_slice16 :
      prod_slice34;

  // The fine shift is loaded with the mask and held until the integer is
  // taken, more than 20 cycles later, so copies taken every cycle have
  // settled long before they are read. Each copy steers a third of the
  // shifter, which keeps the wide fine nets off the increment. The copies
  // carry dont_touch because synthesis would otherwise join them.
  (* dont_touch = "true" *) reg [PROD_FINE_COPIES*PROD_FINE_W-1:0] prod_fine_copy;

  always @(posedge clk) begin
    prod_fine_copy <= {PROD_FINE_COPIES{prod_fine}};
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [PROD_SLICE_W-1:0] prod_shifted;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (part = 0; part < PROD_FINE_COPIES; part = part + 1) begin : g_fine
      localparam integer LOW = part * PROD_PART_W;
      localparam integer HIGH = (LOW + PROD_PART_W > PROD_SLICE_W) ? PROD_SLICE_W : LOW + PROD_PART_W;

      /* verilator lint_off UNUSEDSIGNAL */
      wire [PROD_SLICE_W-1:0] part_shifted = prod_slice >> prod_fine_copy[part*PROD_FINE_W+:PROD_FINE_W];
      /* verilator lint_on UNUSEDSIGNAL */

      assign prod_shifted[HIGH-1:LOW] = part_shifted[HIGH-1:LOW];
    end
  endgenerate

  // A run of ones below the integer means the fraction is exactly one. The
  // increment is formed beside the run test, which only picks. The sum
  // stays below 2 x 10^(P+1).
  wire [RDQ_XCV_INT_W-1:0] prod_int = prod_shifted[RDQ_XCV_INT_W-1:0];

  // Increment carries, as a prefix AND of the integer's low bits. Row l
  // holds the AND of the 2^l bits ending at each bit. Synthesis builds an
  // increment as a chain of ANDs, which the whole-netlist timing cannot
  // take, so the rows keep their own gates (dont_touch).
  (* dont_touch = "true" *) wire [PROD_INC_ROWS*RDQ_XCV_INT_W-1:0] prod_inc_row;

  assign prod_inc_row[0+:RDQ_XCV_INT_W] = prod_int;

  generate
    for (level = 1; level < PROD_INC_ROWS; level = level + 1) begin : g_inc_level
      localparam integer DIST = 1 << (level - 1);
      wire [RDQ_XCV_INT_W-1:0] below = prod_inc_row[(level-1)*RDQ_XCV_INT_W+:RDQ_XCV_INT_W];

      for (bit_index = 0; bit_index < RDQ_XCV_INT_W; bit_index = bit_index + 1) begin : g_bit
        if (bit_index >= DIST) begin : g_merge
          assign prod_inc_row[level*RDQ_XCV_INT_W+bit_index] = below[bit_index] &
              below[bit_index-DIST];
        end else begin : g_pass
          assign prod_inc_row[level*RDQ_XCV_INT_W+bit_index] = below[bit_index];
        end
      end
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  wire [RDQ_XCV_INT_W-1:0] prod_inc_ones =
      prod_inc_row[(PROD_INC_ROWS-1)*RDQ_XCV_INT_W+:RDQ_XCV_INT_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RDQ_XCV_INT_W-1:0] prod_int_up = prod_int ^ {prod_inc_ones[RDQ_XCV_INT_W-2:0], 1'b1};

  // ===========================================================================
  // Binary windows
  // ===========================================================================
  wire [RDQ_WIN_W-1:0] prod_win128 = prod_lead2 ? prod_t[PROD_WIN128+1+:RDQ_WIN_W] :
      prod_t[PROD_WIN128+:RDQ_WIN_W];
  wire [PROD_B64_W-1:0] prod_win64 = prod_lead2 ? prod_t[PROD_WIN64+1+:PROD_B64_W] :
      prod_t[PROD_WIN64+:PROD_B64_W];

  // ===========================================================================
  // Registers
  // ===========================================================================
  always @(posedge clk) begin
    if (prod_align) begin
      prod_y     <= prod_run_ones ? prod_int_up : prod_int;
      prod_zeros <= prod_run_zeros;
      prod_ones  <= prod_run_ones;
    end else if (prod_win_load) begin
      prod_win   <= prod_b64 ? {{(RDQ_WIN_W - PROD_B64_W) {1'b0}}, prod_win64} : prod_win128;
      prod_zeros <= prod_run_zeros & prod_mid_zeros;
      prod_ones  <= prod_run_ones & prod_mid_ones;
      prod_top2  <= prod_lead2;
    end
  end

endmodule
