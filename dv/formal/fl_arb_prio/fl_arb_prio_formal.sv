// fl_arb_prio_formal: formal harness for fl_arb_prio (read with read_slang).
//
// The cell is combinational, so every property is an immediate assertion over a
// free request vector: gnt is one-hot or zero and equals the lowest set bit of
// req (reference req & -req), gnt_valid equals |req, and gnt_idx is the index of
// the grant. The same properties are in dv/assertions/fl_arb_prio_chk.sv, there as
// deferred immediate assertions: the cell has no clock for concurrent SVA.
module fl_arb_prio_formal #(
    parameter integer N = 8
) (
    input wire [N-1:0] req
);

    localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;

    wire [    N-1:0] gnt;
    wire             gnt_valid;
    wire [IDX_W-1:0] gnt_idx;
    wire [    N-1:0] ref_gnt;

    fl_arb_prio #(
        .N(N)
    ) u_dut (
        .req      (req),
        .gnt      (gnt),
        .gnt_valid(gnt_valid),
        .gnt_idx  (gnt_idx)
    );

    assign ref_gnt = req & (~req + 1'b1);

    always @* begin
        a_gnt_onehot : assert ((gnt & (gnt - 1'b1)) == {N{1'b0}});
        a_gnt_lowest : assert (gnt == ref_gnt);
        a_gnt_valid : assert (gnt_valid == (req != {N{1'b0}}));
        a_gnt_idx : assert (!gnt_valid || gnt[gnt_idx]);
    end

    // Reachability: a grant to the top requester.
    always @* begin
        c_top : cover (gnt[N-1]);
    end

endmodule
