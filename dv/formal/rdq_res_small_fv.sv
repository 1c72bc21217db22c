// ============================================================================
// rdq_res_small_fv.sv : residue generator proof at widths 1 to 16
// ============================================================================

module rdq_res_small_fv (
    input wire        res_dec,
    input wire [15:0] res_value
);

  genvar width;

  generate
    for (width = 1; width <= 16; width = width + 1) begin : g_width
      rdq_res_fv #(
          .WIDTH(width)
      ) u_fv (
          .res_dec  (res_dec),
          .res_value(res_value[width-1:0])
      );
    end
  endgenerate

endmodule
