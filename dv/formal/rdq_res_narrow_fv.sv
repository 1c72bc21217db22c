// ============================================================================
// rdq_res_narrow_fv.sv : residue generator proof at the narrow check widths
// ============================================================================

module rdq_res_narrow_fv (
    input wire        res_dec,
    input wire [79:0] res_value
);

  rdq_res_fv #(
      .WIDTH(18)
  ) u_w18 (
      .res_dec  (res_dec),
      .res_value(res_value[17:0])
  );

  rdq_res_fv #(
      .WIDTH(24)
  ) u_w24 (
      .res_dec  (res_dec),
      .res_value(res_value[23:0])
  );

  rdq_res_fv #(
      .WIDTH(64)
  ) u_w64 (
      .res_dec  (res_dec),
      .res_value(res_value[63:0])
  );

  rdq_res_fv #(
      .WIDTH(67)
  ) u_w67 (
      .res_dec  (res_dec),
      .res_value(res_value[66:0])
  );

  rdq_res_fv #(
      .WIDTH(80)
  ) u_w80 (
      .res_dec  (res_dec),
      .res_value(res_value)
  );

endmodule
