// fl_sched_cnt3: "at least one / two / three bits set" over N inputs, combinational.
//
// A balanced tree of two-input nodes, each combining the saturated counts (0, 1, 2, 3 or
// more) of its two halves: $clog2(N) levels of a few gates, no adder chain. Used for the
// per-bank count of queued row hits.
module fl_sched_cnt3 #(
    parameter integer N = 64
) (
    input  wire [N-1:0] in,
    output wire         ge1,
    output wire         ge2,
    output wire         ge3
);

    localparam integer LEVELS = (N > 1) ? $clog2(N) : 0;
    localparam integer P = 1 << LEVELS;
    localparam integer NODES = 2 * P - 1;

    initial begin
        if (N < 1) begin
            $error("fl_sched_cnt3: N must be at least 1 (%m)");
            $finish;
        end
    end

    // Level l holds P >> l nodes from offset 2P - (2P >> l); level 0 is the padded input.
    wire [NODES-1:0] n1;
    wire [NODES-1:0] n2;
    wire [NODES-1:0] n3;

    genvar l;
    genvar n;
    generate
        for (n = 0; n < P; n = n + 1) begin : g_leaf
            if (n < N) begin : g_in
                assign n1[n] = in[n];
            end else begin : g_pad
                assign n1[n] = 1'b0;
            end
            assign n2[n] = 1'b0;
            assign n3[n] = 1'b0;
        end
        for (l = 1; l <= LEVELS; l = l + 1) begin : g_level
            for (n = 0; n < (P >> l); n = n + 1) begin : g_node
                localparam integer A = (2 * P - ((2 * P) >> (l - 1))) + 2 * n;
                localparam integer B = A + 1;
                localparam integer O = (2 * P - ((2 * P) >> l)) + n;
                assign n1[O] = n1[A] || n1[B];
                assign n2[O] = n2[A] || n2[B] || (n1[A] && n1[B]);
                assign n3[O] = n3[A] || n3[B] || (n2[A] && n1[B]) || (n1[A] && n2[B]);
            end
        end
    endgenerate

    assign ge1 = n1[NODES-1];
    assign ge2 = n2[NODES-1];
    assign ge3 = n3[NODES-1];

endmodule
