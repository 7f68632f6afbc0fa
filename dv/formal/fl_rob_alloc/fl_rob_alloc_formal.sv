// fl_rob_alloc_formal: formal harness for fl_rob_alloc (read with read_slang).
//
// Environment: reset in the first cycle; rel_oh releases one allocated entry or
// none (one-hot or zero, and only an entry the harness counts as allocated).
// The harness keeps its own allocation vector: set by a take of the offered
// entry (rob_alloc with rob_alloc_valid), cleared by rel_oh.
// Properties: the offered entry is not allocated (no entry handed out twice),
// the design's free vector is the complement of the allocation vector, so the
// number of free entries is DEPTH minus the entries taken and not released; an
// entry is offered exactly when, one cycle earlier, some entry was neither
// allocated nor being taken (except in the first cycle after reset, which has no
// offer); rob_empty is high exactly when no entry is allocated. The same
// properties are concurrent SVA in dv/assertions/fl_rob_alloc_chk.sv.
module fl_rob_alloc_formal #(
    parameter integer DEPTH = 8
) (
    input wire             clk,
    input wire             rst,
    input wire             rob_alloc,
    input wire [DEPTH-1:0] rel_oh
);

    localparam integer IDX_W = $clog2(DEPTH);
    localparam [DEPTH-1:0] NONE = {DEPTH{1'b0}};
    localparam [DEPTH-1:0] ALL = {DEPTH{1'b1}};

    wire             rob_alloc_valid;
    wire [IDX_W-1:0] rob_alloc_idx;
    wire             rob_empty;

    fl_rob_alloc #(
        .DEPTH(DEPTH)
    ) u_dut (
        .clk            (clk),
        .rst            (rst),
        .rob_alloc_valid(rob_alloc_valid),
        .rob_alloc_idx  (rob_alloc_idx),
        .rob_alloc      (rob_alloc),
        .rel_oh         (rel_oh),
        .rob_empty      (rob_empty)
    );

    reg              past_valid = 1'b0;
    reg  [DEPTH-1:0] alloc_reg;
    reg              all_busy_d;
    reg              seen_full;
    wire             take;
    wire [DEPTH-1:0] take_oh;

    assign take    = rob_alloc && rob_alloc_valid;
    assign take_oh = take ? (1 << rob_alloc_idx) : NONE;

    always @(posedge clk) begin
        past_valid <= 1'b1;
    end

    always @(posedge clk) begin
        if (rst) begin
            alloc_reg  <= NONE;
            all_busy_d <= 1'b1;
            seen_full  <= 1'b0;
        end else begin
            alloc_reg  <= (alloc_reg | take_oh) & ~rel_oh;
            all_busy_d <= (alloc_reg | take_oh) == ALL;
            seen_full  <= seen_full || (alloc_reg == ALL);
        end
    end

    // Environment
    always @* begin
        if (!past_valid) begin
            m_reset : assume (rst);
        end
        m_rel_onehot : assume ((rel_oh & (rel_oh - 1'b1)) == NONE);
        m_rel_allocated : assume ((rel_oh & ~alloc_reg) == NONE);
    end

    // Properties (checked out of reset)
    always @* begin
        if (past_valid && !rst) begin
            a_offer_free : assert (!rob_alloc_valid || !alloc_reg[rob_alloc_idx]);
            a_free_vector : assert (u_dut.free_reg == ~alloc_reg);
            a_offer_present : assert (rob_alloc_valid == !all_busy_d);
            a_empty : assert (rob_empty == (alloc_reg == NONE));
        end
    end

    // Reachability: every entry allocated, and an offer again after that.
    always @* begin
        if (past_valid && !rst) begin
            c_all_allocated : cover (alloc_reg == ALL);
            c_reoffer : cover (seen_full && rob_alloc_valid);
        end
    end

endmodule
