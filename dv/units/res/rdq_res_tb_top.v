// ============================================================================
// rdq_res_tb_top.v : residue generators at the design widths
// ============================================================================
module rdq_res_tb_top (
    input  wire         res_dec,
    input  wire [415:0] res_value,
    output wire [ 55:0] res_out,
    output wire [ 27:0] res_mod3,
    input  wire [  3:0] mul_a,
    input  wire [  3:0] mul_b,
    output wire [  3:0] mul_out
);

    // Widths in the order of the output slices, each unsigned then signed
    localparam [7*12-1:0] WIDTHS = {12'd416, 12'd344, 12'd341, 12'd144,
                                    12'd136, 12'd133, 12'd113};

    genvar slot;

    generate
        for (slot = 0; slot < 14; slot = slot + 1) begin : g_res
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
