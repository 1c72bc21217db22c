// ============================================================================
// rdq_res_fv.sv : proof harness of the residue generator
// ============================================================================

module rdq_res_fv #(
    parameter integer WIDTH = 144
) (
    input wire             res_dec,
    input wire [WIDTH-1:0] res_value
);

  localparam integer GROUPS = (WIDTH + 3) / 4;
  localparam integer LEVELS = $clog2(GROUPS);
  localparam integer LEAVES = 1 << LEVELS;
  localparam integer NODES = 2 * LEAVES - 1;
  localparam integer DIRECT = 12;

  // --------------------------------------------------------------------------
  // Generators
  // --------------------------------------------------------------------------
  wire [3:0] plain_out;
  wire [1:0] plain_mod3;
  wire [3:0] signed_out;
  wire [1:0] signed_mod3;

  rdq_res #(
      .WIDTH (WIDTH),
      .SIGNED(0)
  ) u_plain (
      .res_dec  (res_dec),
      .res_value(res_value),
      .res_out  (plain_out),
      .res_mod3 (plain_mod3)
  );

  rdq_res #(
      .WIDTH (WIDTH),
      .SIGNED(1)
  ) u_signed (
      .res_dec  (res_dec),
      .res_value(res_value),
      .res_out  (signed_out),
      .res_mod3 (signed_mod3)
  );

  // --------------------------------------------------------------------------
  // Reference by exact sums
  // --------------------------------------------------------------------------
  // Every group weighs 1 modulo the modulus (16 modulo 15, 10 modulo 9), so
  // the value modulo m is the exact sum of its groups modulo m. The sum is
  // formed as a balanced tree and reduced by % once.
  wire [4*LEAVES-1:0] groups = res_value;
  wire [4:0] modulus = res_dec ? 5'd9 : 5'd15;
  logic [11:0] tree[NODES];

  always_comb begin
    for (int node = NODES - 1; node >= 0; node--) begin
      if (node >= LEAVES - 1) tree[node] = {8'd0, groups[4*(node-LEAVES+1)+:4]};
      else tree[node] = tree[2*node+1] + tree[2*node+2];
    end
  end

  // A set top bit of a signed field takes 2^WIDTH off a binary value and
  // 10^GROUPS off a decimal one.
  localparam [4:0] BIN_FIELD = (2 ** (WIDTH % 4)) % 15;
  wire [4:0] field = res_dec ? 5'd1 : BIN_FIELD;
  wire       negative = res_value[WIDTH-1];
  wire [4:0] plain_ref = 5'(tree[0] % modulus);
  wire [4:0] signed_ref = negative ? (plain_ref + modulus - field) % modulus : plain_ref;

  // --------------------------------------------------------------------------
  // Reference by the whole value
  // --------------------------------------------------------------------------
  // Narrow fields are also compared with the value itself: the binary field
  // as a number, the decimal field as digits weighted by powers of ten.
  localparam integer DEC_BITS = 4 * GROUPS + 4;
  logic [DEC_BITS-1:0] dec_value;

  always_comb begin
    dec_value = '0;
    for (int group = GROUPS - 1; group >= 0; group--)
      dec_value = dec_value * 10 + groups[4*group+:4];
  end

  wire [4:0] value_ref = res_dec ? 5'(dec_value % 9) : 5'(res_value % 15);
  wire [4:0] signed_value_ref = negative ? (value_ref + modulus - field) % modulus : value_ref;

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    assert ({1'b0, plain_out} == plain_ref);
    assert ({1'b0, signed_out} == signed_ref);
    assert ({3'b0, plain_mod3} == plain_ref % 3);
    assert ({3'b0, signed_mod3} == signed_ref % 3);
    if (WIDTH <= DIRECT) begin
      assert ({1'b0, plain_out} == value_ref);
      assert ({1'b0, signed_out} == signed_value_ref);
    end
  end

endmodule
