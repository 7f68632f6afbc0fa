// fl_age_matrix: allocation-order (age) matrix over N entries with an oldest pick.
//
// older[i*N+j] = 1 means entry j was allocated before entry i. An allocation of
// entry a (alloc_valid, alloc_idx) makes a the youngest: row a becomes all ones
// (except the diagonal) and column a all zeros, in the next cycle. At most one
// allocation per cycle. Freeing is implicit: a free entry does not request; its
// matrix bits are stale and must be masked by the user's liveness bits.
// oldest = one-hot of the oldest requesting entry, combinational from req and the
// registered matrix: oldest[i] = req[i] && !(|(req & older row i)).
// Only the N*(N-1)/2 bits below the diagonal are flops; older[j*N+i] for j < i is
// their complement. Reset: entry order by index (entry 0 oldest), a total order,
// so oldest is one-hot for any non-zero req. An alloc_idx >= N allocates nothing.
module fl_age_matrix #(
    parameter integer N = 8
) (
    input  wire                                    clk,
    input  wire                                    rst,
    // Allocation
    input  wire                                    alloc_valid,
    input  wire [((N > 1) ? $clog2(N) : 1) - 1:0] alloc_idx,
    // Oldest pick
    input  wire [                           N-1:0] req,
    output wire [                           N-1:0] oldest,
    // Full matrix, for users that need pairwise order
    output wire [                         N*N-1:0] older
);

    localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;

    initial begin
        if ((N < 2) || (N > 64)) begin
            $error("fl_age_matrix: N must be in 2..64");
            $finish;
        end
    end

    wire [N-1:0] alloc_sel;

    genvar i;
    genvar j;
    generate
        for (i = 0; i < N; i = i + 1) begin : g_alloc
            localparam [IDX_W-1:0] ENTRY = i;
            assign alloc_sel[i] = alloc_valid && (alloc_idx == ENTRY);
        end
    endgenerate

    generate
        for (i = 0; i < N; i = i + 1) begin : g_row
            for (j = 0; j < N; j = j + 1) begin : g_col
                if (j < i) begin : g_flop
                    // older_reg = 1: entry j is older than entry i.
                    reg older_reg;
                    always @(posedge clk) begin
                        if (rst) begin
                            older_reg <= 1'b1;
                        end else if (alloc_sel[i]) begin
                            older_reg <= 1'b1;
                        end else if (alloc_sel[j]) begin
                            older_reg <= 1'b0;
                        end
                    end
                    assign older[i*N+j] = older_reg;
                end else if (j > i) begin : g_mirror
                    assign older[i*N+j] = ~g_row[j].g_col[i].g_flop.older_reg;
                end else begin : g_diag
                    assign older[i*N+j] = 1'b0;
                end
            end
            assign oldest[i] = req[i] & ~(|(req & older[i*N+:N]));
        end
    endgenerate

endmodule
