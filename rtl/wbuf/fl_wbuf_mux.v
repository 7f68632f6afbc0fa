// fl_wbuf_mux: one-hot AND-OR select, combinational.
//
// out = OR over k of (sel[k] ? in[k*W +: W] : 0). Each output bit is a reduction OR of N
// terms (a balanced tree after synthesis). With no select bit set out is zero; with several
// set it is the OR of the selected inputs (the callers select with one-hot CAM results).
module fl_wbuf_mux #(
    parameter integer N = 4,
    parameter integer W = 8
) (
    input  wire [  N-1:0] sel,
    input  wire [N*W-1:0] in,
    output wire [  W-1:0] out
);

    initial begin
        if (N < 1 || W < 1) begin
            $error("fl_wbuf_mux: N and W must be at least 1 (%m)");
            $finish;
        end
    end

    genvar gb;
    genvar gk;
    generate
        for (gb = 0; gb < W; gb = gb + 1) begin : g_bit
            wire [N-1:0] col;
            for (gk = 0; gk < N; gk = gk + 1) begin : g_in
                assign col[gk] = sel[gk] & in[gk*W+gb];
            end
            assign out[gb] = |col;
        end
    endgenerate

endmodule
