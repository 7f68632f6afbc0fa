// fl_onehot_enc: one-hot to binary encoder (OR tree), combinational.
//
// idx[b] is the OR of every onehot bit whose index has bit b set; valid is the OR
// of all bits. With more than one bit set idx is the OR of their indices (a usage
// error, flagged by the bound checker). With no bit set idx is 0.
module fl_onehot_enc #(
    parameter integer N = 8
) (
    input  wire [                           N-1:0] onehot,
    output wire [((N > 1) ? $clog2(N) : 1) - 1:0] idx,
    output wire                                    valid
);

    localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;

    initial begin
        if (N < 1) begin
            $error("fl_onehot_enc: N must be at least 1");
            $finish;
        end
    end

    genvar b;
    genvar i;
    generate
        for (b = 0; b < IDX_W; b = b + 1) begin : g_idx_bit
            wire [N-1:0] sel;
            for (i = 0; i < N; i = i + 1) begin : g_term
                if (((i >> b) & 1) == 1) begin : g_used
                    assign sel[i] = onehot[i];
                end else begin : g_unused
                    assign sel[i] = 1'b0;
                end
            end
            assign idx[b] = |sel;
        end
    endgenerate

    assign valid = |onehot;

endmodule
