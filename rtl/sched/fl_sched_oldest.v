// fl_sched_oldest: oldest requesting entry of a transaction queue, combinational.
//
// oldest[i] = req[i] && !(|(req & older[i*N +: N])), with older[i*N+j] = entry j is older than
// entry i (the queue's age matrix). The matrix is a total order over valid entries, so the
// result is one-hot for a non-zero req and zero otherwise. Depth: one N-input AND-OR per
// entry (log4(N) gate levels), no compare chain.
module fl_sched_oldest #(
    parameter integer N = 32
) (
    input  wire [  N-1:0] req,
    input  wire [N*N-1:0] older,
    output wire [  N-1:0] oldest
);

    initial begin
        if ((N < 2) || (N > 64)) begin
            $error("fl_sched_oldest: N must be in 2..64 (%m)");
            $finish;
        end
    end

    genvar i;
    generate
        for (i = 0; i < N; i = i + 1) begin : g_entry
            assign oldest[i] = req[i] && !(|(req & older[i*N+:N]));
        end
    endgenerate

endmodule
