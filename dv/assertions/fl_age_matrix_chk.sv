// fl_age_matrix_chk: bound checker for fl_age_matrix.
//
// Reference: an allocation timestamp per entry (reset order: by index). Checks:
// alloc_idx in range; oldest is one-hot, only among requesters, present whenever
// any request is, and is the requester with the smallest timestamp; every
// off-diagonal matrix bit older[i*N+j] equals (stamp[j] < stamp[i]).
module fl_age_matrix_chk #(
    parameter integer N = 8
) (
    input wire                                    clk,
    input wire                                    rst,
    input wire                                    alloc_valid,
    input wire [((N > 1) ? $clog2(N) : 1) - 1:0] alloc_idx,
    input wire [                           N-1:0] req,
    input wire [                           N-1:0] oldest,
    input wire [                         N*N-1:0] older
);

    longint unsigned stamp[N];
    longint unsigned alloc_cnt;
    logic [N-1:0]    ref_oldest;
    logic            older_mismatch;

    always_ff @(posedge clk) begin
        if (rst) begin
            for (int i = 0; i < N; i++) begin
                stamp[i] <= 64'(unsigned'(i));
            end
            alloc_cnt <= 64'(unsigned'(N));
        end else if (alloc_valid && (int'(alloc_idx) < N)) begin
            stamp[alloc_idx] <= alloc_cnt;
            alloc_cnt <= alloc_cnt + 1;
        end
    end

    always_comb begin
        longint unsigned best;
        ref_oldest = '0;
        best = '1;
        for (int i = 0; i < N; i++) begin
            if (req[i] && (stamp[i] < best)) begin
                best       = stamp[i];
                ref_oldest = '0;
                ref_oldest[i] = 1'b1;
            end
        end
    end

    always_comb begin
        older_mismatch = 1'b0;
        for (int i = 0; i < N; i++) begin
            for (int j = 0; j < N; j++) begin
                if ((i != j) && (older[i*N+j] != (stamp[j] < stamp[i]))) begin
                    older_mismatch = 1'b1;
                end
            end
        end
    end

    a_alloc_idx_range :
    assert property (@(posedge clk) disable iff (rst) alloc_valid |-> int'(alloc_idx) < N)
    else $error("fl_age_matrix_chk: alloc_idx %0d out of range", alloc_idx);
    a_oldest_onehot :
    assert property (@(posedge clk) disable iff (rst) $onehot0(oldest))
    else $error("fl_age_matrix_chk: oldest not one-hot");
    a_oldest_to_req :
    assert property (@(posedge clk) disable iff (rst) (oldest & ~req) == '0)
    else $error("fl_age_matrix_chk: oldest is not a requester");
    a_oldest_any :
    assert property (@(posedge clk) disable iff (rst) (req != '0) |-> (oldest != '0))
    else $error("fl_age_matrix_chk: requests but no oldest");
    a_oldest_order :
    assert property (@(posedge clk) disable iff (rst) oldest == ref_oldest)
    else $error("fl_age_matrix_chk: oldest %h, reference %h", oldest, ref_oldest);
    a_older_matrix :
    assert property (@(posedge clk) disable iff (rst) !older_mismatch)
    else $error("fl_age_matrix_chk: older matrix does not match the allocation order");

endmodule
