// fl_wbuf_popcnt: population count (number of set bits), combinational adder tree.
//
// The input is zero-padded to a power of two P; level l (1..log2 P) holds P >> l partial sums
// of l+1 bits, each the sum of two sums of the level below, so the depth is log2 P adders of
// growing width (no carry chain through all N bits).
module fl_wbuf_popcnt #(
    parameter integer N = 32
) (
    input  wire [              N-1:0] in,
    output wire [$clog2(N + 1) - 1:0] cnt
);

    localparam integer LEVELS = (N > 1) ? $clog2(N) : 1;
    localparam integer PAD_N = 1 << LEVELS;
    localparam integer CNT_W = $clog2(N + 1);

    initial begin
        if (N < 1) begin
            $error("fl_wbuf_popcnt: N must be at least 1 (%m)");
            $finish;
        end
    end

    // Offset of level l in the flat node vector: level m has PAD_N >> m nodes of m+1 bits.
    function integer lvl_offset;
        input integer level;
        integer m;
        begin
            lvl_offset = 0;
            for (m = 0; m < level; m = m + 1) begin
                lvl_offset = lvl_offset + (PAD_N >> m) * (m + 1);
            end
        end
    endfunction

    localparam integer NODE_BITS = lvl_offset(LEVELS + 1);

    wire [NODE_BITS-1:0] node;

    genvar gl;
    genvar gk;
    generate
        for (gk = 0; gk < PAD_N; gk = gk + 1) begin : g_leaf
            if (gk < N) begin : g_in
                assign node[gk] = in[gk];
            end else begin : g_pad
                assign node[gk] = 1'b0;
            end
        end
        for (gl = 1; gl <= LEVELS; gl = gl + 1) begin : g_level
            localparam integer OFS = lvl_offset(gl);
            localparam integer OFS_C = lvl_offset(gl - 1);
            for (gk = 0; gk < (PAD_N >> gl); gk = gk + 1) begin : g_node
                wire [gl-1:0] lo = node[OFS_C+(2*gk)*gl+:gl];
                wire [gl-1:0] hi = node[OFS_C+(2*gk+1)*gl+:gl];
                assign node[OFS+gk*(gl+1)+:gl+1] = {1'b0, lo} + {1'b0, hi};
            end
        end
    endgenerate

    wire [LEVELS:0] total = node[NODE_BITS-1-:LEVELS+1];

    generate
        if (CNT_W > LEVELS + 1) begin : g_wide
            assign cnt = {{(CNT_W - LEVELS - 1) {1'b0}}, total};
        end else begin : g_fit
            // The sum never exceeds N, which fits in CNT_W bits.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [LEVELS:0] total_fit = total;
            /* verilator lint_on UNUSEDSIGNAL */
            assign cnt = total_fit[CNT_W-1:0];
        end
    endgenerate

endmodule
