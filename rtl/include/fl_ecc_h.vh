// SECDED code constants of fl_ecc_enc and fl_ecc_dec (one definition keeps the encoder and
// the decoder on the same code). Included in the module body of both, after DATA_W and HAM_W
// (Hamming check bits, ECC_W - 1) are defined; constant functions only, evaluated at
// elaboration. No include guard: each module needs its own copy of the functions.

// Position code of data bit j: the j-th integer >= 3 that is not a power of two.
function [15:0] data_pos;
    input integer j;
    integer p;
    integer n;
    begin
        p = 2;
        n = 0;
        while (n <= j) begin
            p = p + 1;
            if ((p & (p - 1)) != 0) begin
                n = n + 1;
            end
        end
        data_pos = p[15:0];
    end
endfunction

// Data bits covered by Hamming check bit i.
function [DATA_W-1:0] ham_mask;
    input integer i;
    integer j;
    begin
        ham_mask = {DATA_W{1'b0}};
        for (j = 0; j < DATA_W; j = j + 1) begin
            ham_mask[j] = (data_pos(j) & (16'd1 << i)) != 16'd0;
        end
    end
endfunction

// Smallest Hamming width whose position codes hold DATA_W data and HAM_W check bits.
function integer ham_width;
    input integer width;
    integer r;
    begin
        ham_width = 0;
        for (r = 16; r >= 2; r = r - 1) begin
            if ((1 << r) >= width + r + 1) begin
                ham_width = r;
            end
        end
    end
endfunction
