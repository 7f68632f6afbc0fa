// fl_prefix_or: parallel-prefix OR (Kogge-Stone tree), combinational.
//
// out[i] = |in[i:0]. Depth is $clog2(N) levels of two-input OR gates.
// Used for priority picks (lowest set bit) and thermometer masks.
module fl_prefix_or #(
    parameter integer N = 8
) (
    input  wire [N-1:0] in,
    output wire [N-1:0] out
);

    localparam integer LEVELS = $clog2(N);

    initial begin
        if (N < 1) begin
            $error("fl_prefix_or: N must be at least 1");
            $finish;
        end
    end

    // Level l occupies stage[l*N +: N]; level 0 is the input.
    wire [(LEVELS+1)*N-1:0] stage;

    assign stage[N-1:0] = in;

    // Node k is bit k % N of level k / N (constant arithmetic on the genvar).
    genvar k;
    generate
        for (k = 0; k < LEVELS * N; k = k + 1) begin : g_node
            localparam integer L = k / N;
            localparam integer I = k % N;
            if (I >= (1 << L)) begin : g_or
                assign stage[(L+1)*N+I] = stage[L*N+I] | stage[L*N+I-(1<<L)];
            end else begin : g_pass
                assign stage[(L+1)*N+I] = stage[L*N+I];
            end
        end
    endgenerate

    assign out = stage[LEVELS*N+:N];

endmodule
