// ============================================================================
// rdq_res_mul_fv.sv : proof harness of the residue product
// ============================================================================

module rdq_res_mul_fv (
    input wire       res_dec,
    input wire [3:0] res_a,
    input wire [3:0] res_b
);

  wire [3:0] res_out;

  rdq_res_mul u_mul (
      .res_dec(res_dec),
      .res_a  (res_a),
      .res_b  (res_b),
      .res_out(res_out)
  );

  // Inputs stand for their value modulo m anywhere in 0 to 15, so all 256
  // pairs are legal in both radixes.
  wire [7:0] product = res_a * res_b;
  wire [7:0] reference = res_dec ? product % 8'd9 : product % 8'd15;

  always_comb begin
    assert ({4'b0, res_out} == reference);
  end

endmodule
