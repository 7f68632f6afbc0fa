// fl_ecc_enc: SECDED encoder (extended Hamming code) for one data word.
//
// check[i], i < ECC_W-1: XOR of the data bits d[j] whose position code pos(j) has bit i set;
// pos(j) is the j-th integer >= 3 that is not a power of two (3, 5, 6, 7, 9, ...).
// check[ECC_W-1]: overall parity, the XOR of every data bit and of check[ECC_W-2:0] (computed
// here directly from the data bits whose position code has an even number of ones).
// DATA_W 64 gives the (72,64) code with ECC_W 8, DATA_W 32 the (39,32) code with ECC_W 7.
// Latency: combinational (the user registers). No handshake.
module fl_ecc_enc #(
    parameter integer DATA_W = 64,
    // Check bits: Hamming bits plus the overall parity bit (default derived from DATA_W).
    parameter integer ECC_W  = (DATA_W <= 1) ? 3 : (DATA_W <= 4) ? 4 : (DATA_W <= 11) ? 5 :
                               (DATA_W <= 26) ? 6 : (DATA_W <= 57) ? 7 : (DATA_W <= 120) ? 8 : 9
) (
    // Data word
    input  wire [DATA_W-1:0] data,
    // Check bits
    output wire [ ECC_W-1:0] check
);

    localparam integer HAM_W = ECC_W - 1;

    // SECDED code constants, shared with the other half of the codec.
    `include "fl_ecc_h.vh"

    // Data bits covered by the overall parity: XOR of a data bit and of the Hamming bits that
    // cover it is the data bit taken (1 + popcount(pos)) times.
    function [DATA_W-1:0] par_mask;
        input integer width;
        integer j;
        integer i;
        integer ones;
        reg [15:0] pos;
        begin
            par_mask = {DATA_W{1'b0}};
            for (j = 0; j < width; j = j + 1) begin
                pos  = data_pos(j);
                ones = 0;
                for (i = 0; i < HAM_W; i = i + 1) begin
                    if (pos[i]) begin
                        ones = ones + 1;
                    end
                end
                par_mask[j] = (ones & 1) == 0;
            end
        end
    endfunction

    initial begin
        if (DATA_W < 1 || DATA_W > 247) begin
            $error("fl_ecc_enc: DATA_W must be 1..247 (%m)");
            $finish;
        end
        if (ECC_W != ham_width(DATA_W) + 1) begin
            $error("fl_ecc_enc: ECC_W must be %0d for DATA_W %0d (%m)", ham_width(DATA_W) + 1,
                   DATA_W);
            $finish;
        end
    end

    genvar gi;
    generate
        for (gi = 0; gi < HAM_W; gi = gi + 1) begin : g_ham
            localparam [DATA_W-1:0] MASK = ham_mask(gi);
            assign check[gi] = ^(data & MASK);
        end
    endgenerate

    localparam [DATA_W-1:0] PAR_MASK = par_mask(DATA_W);
    assign check[HAM_W] = ^(data & PAR_MASK);

endmodule
