// ============================================================================
// rdq_res_tb_top.v : residue generators at the design widths
// ============================================================================
module rdq_res_tb_top (
    input  wire         res_dec,
    input  wire [415:0] res_value,
    output wire [159:0] res_out,
    output wire [ 79:0] res_mod3,
    input  wire [  3:0] mul_a,
    input  wire [  3:0] mul_b,
    output wire [  3:0] mul_out
);

    // Widths in the order of the output slices, each unsigned then signed
    localparam [20*12-1:0] WIDTHS = {12'd342, 12'd256, 12'd152, 12'd148, 12'd147, 12'd144,
                                      12'd140, 12'd136, 12'd126, 12'd118, 12'd116, 12'd115,
                                      12'd113, 12'd102, 12'd95, 12'd80, 12'd67, 12'd64,
                                      12'd24, 12'd18};

    genvar slot;

    generate
        for (slot = 0; slot < 40; slot = slot + 1) begin : g_res
            localparam integer WIDTH = WIDTHS[12*(slot/2)+:12];
            rdq_res #(
                .WIDTH  (WIDTH),
                .SIGNED (slot % 2)
            ) u_res (
                .res_dec   (res_dec),
                .res_value (res_value[WIDTH-1:0]),
                .res_out   (res_out[4*slot+:4]),
                .res_mod3  (res_mod3[2*slot+:2])
            );
        end
    endgenerate

    rdq_res_mul u_mul (
        .res_dec (res_dec),
        .res_a   (mul_a),
        .res_b   (mul_b),
        .res_out (mul_out)
    );

endmodule
