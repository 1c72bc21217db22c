// ============================================================================
// rdq_dpd_tb_top.v : declet decoder and encoder side by side
// ============================================================================
module rdq_dpd_tb_top (
    input  wire [ 9:0] dec_declet,
    output wire [11:0] dec_digits,
    input  wire [11:0] enc_digits,
    output wire [ 9:0] enc_declet
);

    rdq_dpd_dec u_dec (
        .declet (dec_declet),
        .digits (dec_digits)
    );

    rdq_dpd_enc u_enc (
        .digits (enc_digits),
        .declet (enc_declet)
    );

endmodule
