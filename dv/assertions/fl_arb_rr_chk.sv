// fl_arb_rr_chk: bound checker for fl_arb_rr.
//
// Grant: one-hot or zero, only to a requester, present whenever any request is,
// gnt_valid and gnt_idx consistent with gnt. Usage: ack only with a grant.
// Lock-in: a grant not acked stays while its request stays. Fairness: while a
// requester holds its request it sees at most N-1 acks to other requesters.
module fl_arb_rr_chk #(
    parameter integer N = 4
) (
    input wire                                    clk,
    input wire                                    rst,
    input wire [                           N-1:0] req,
    input wire                                    ack,
    input wire [                           N-1:0] gnt,
    input wire                                    gnt_valid,
    input wire [((N > 1) ? $clog2(N) : 1) - 1:0] gnt_idx
);

    int unsigned wait_acks[N];

    // Acks to others while requester i keeps requesting without being served.
    always_ff @(posedge clk) begin
        for (int i = 0; i < N; i++) begin
            if (rst || !req[i] || (ack && gnt[i])) begin
                wait_acks[i] <= 0;
            end else if (ack) begin
                wait_acks[i] <= wait_acks[i] + 1;
            end
        end
    end

    a_gnt_onehot :
    assert property (@(posedge clk) disable iff (rst) $onehot0(gnt))
    else $error("fl_arb_rr_chk: gnt not one-hot");
    a_gnt_to_req :
    assert property (@(posedge clk) disable iff (rst) (gnt & ~req) == '0)
    else $error("fl_arb_rr_chk: grant to a non-requester");
    a_gnt_any :
    assert property (@(posedge clk) disable iff (rst) (req != '0) |-> (gnt != '0))
    else $error("fl_arb_rr_chk: requests but no grant");
    a_gnt_valid :
    assert property (@(posedge clk) disable iff (rst) gnt_valid == (gnt != '0))
    else $error("fl_arb_rr_chk: gnt_valid does not match gnt");
    a_gnt_idx :
    assert property (@(posedge clk) disable iff (rst) gnt_valid |-> gnt[gnt_idx])
    else $error("fl_arb_rr_chk: gnt_idx does not match gnt");
    a_ack_with_gnt :
    assert property (@(posedge clk) disable iff (rst) ack |-> gnt_valid)
    else $error("fl_arb_rr_chk: ack without a grant");
    a_lock_in :
    assert property (@(posedge clk) disable iff (rst) gnt_valid && !ack |=> ((req & $past(
        gnt
    )) == '0) || (gnt == $past(
        gnt
    )))
    else $error("fl_arb_rr_chk: grant moved before ack");

    genvar gi;
    generate
        for (gi = 0; gi < N; gi++) begin : g_fair
            a_no_starve :
            assert property (@(posedge clk) disable iff (rst) int'(wait_acks[gi]) <= N - 1)
            else $error("fl_arb_rr_chk: requester %0d passed over %0d times", gi, wait_acks[gi]);
        end
    endgenerate

endmodule
