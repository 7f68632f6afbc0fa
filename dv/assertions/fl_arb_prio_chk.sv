// fl_arb_prio_chk: bound checker for fl_arb_prio (combinational, so the checks
// are deferred immediate assertions evaluated after the inputs settle).
//
// gnt is the lowest set bit of req (reference: req & -req), one-hot or zero;
// gnt_valid equals |req; gnt_idx is the index of the grant.
module fl_arb_prio_chk #(
    parameter integer N = 8
) (
    input wire [                           N-1:0] req,
    input wire [                           N-1:0] gnt,
    input wire                                    gnt_valid,
    input wire [((N > 1) ? $clog2(N) : 1) - 1:0] gnt_idx
);

    logic [N-1:0] ref_gnt;

    assign ref_gnt = req & (~req + 1'b1);

    always_comb begin
        a_gnt_onehot :
        assert final ($onehot0(gnt))
        else $error("fl_arb_prio_chk: gnt not one-hot");
        a_gnt_lowest :
        assert final (gnt == ref_gnt)
        else $error("fl_arb_prio_chk: gnt %b is not the lowest request of %b", gnt, req);
        a_gnt_valid :
        assert final (gnt_valid == (req != '0))
        else $error("fl_arb_prio_chk: gnt_valid does not match req");
        a_gnt_idx :
        assert final (!gnt_valid || gnt[gnt_idx])
        else $error("fl_arb_prio_chk: gnt_idx does not match gnt");
    end

endmodule
