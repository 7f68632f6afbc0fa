// fl_arb_prio: fixed-priority arbiter, lowest index wins, combinational.
//
// gnt is one-hot (or zero when no request), gnt_valid is |req, gnt_idx is the
// binary index of the grant (0 when no request). Structure: a parallel-prefix OR
// (fl_prefix_or) finds "a lower request exists" for every bit in $clog2(N) levels,
// then the one-hot grant is encoded by an OR tree (fl_onehot_enc).
module fl_arb_prio #(
    parameter integer N = 8
) (
    input  wire [                           N-1:0] req,
    output wire [                           N-1:0] gnt,
    output wire                                    gnt_valid,
    output wire [((N > 1) ? $clog2(N) : 1) - 1:0] gnt_idx
);

    initial begin
        if (N < 1) begin
            $error("fl_arb_prio: N must be at least 1");
            $finish;
        end
    end

    wire [N-1:0] lower_req;

    // lower_req[i] = |req[i-1:0]
    generate
        if (N > 1) begin : g_lower
            fl_prefix_or #(
                .N(N - 1)
            ) u_prefix (
                .in (req[N-2:0]),
                .out(lower_req[N-1:1])
            );
            assign lower_req[0] = 1'b0;
        end else begin : g_single
            assign lower_req = 1'b0;
        end
    endgenerate

    assign gnt = req & ~lower_req;

    fl_onehot_enc #(
        .N(N)
    ) u_enc (
        .onehot(gnt),
        .idx   (gnt_idx),
        .valid (gnt_valid)
    );

endmodule
