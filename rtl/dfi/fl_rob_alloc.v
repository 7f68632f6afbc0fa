// fl_rob_alloc: free list of the read reorder buffer.
//
// One bit per entry (1 = free). The offered entry (rob_alloc_valid, rob_alloc_idx) is a
// register: the lowest free entry, recomputed every cycle; rob_alloc takes it in the cycle it
// is offered, and the next offer is then the lowest free entry other than the taken one
// (both candidates come from fl_lzc trees over the registered free vector, so rob_alloc only
// drives a final 2:1 select). An entry released in cycle t is free from cycle t+1 and can be
// offered from cycle t+2. rob_empty (registered) is high when every entry is free, counting an
// offered entry taken by rob_alloc as allocated from the next cycle on.
// Handshake: rob_alloc is valid only while rob_alloc_valid is high.
module fl_rob_alloc #(
    parameter integer DEPTH = 64
) (
    input  wire                     clk,
    input  wire                     rst,
    // Allocation (arbiter)
    output wire                     rob_alloc_valid,
    output wire [$clog2(DEPTH)-1:0] rob_alloc_idx,
    input  wire                     rob_alloc,
    // Release: entries freed this cycle (one-hot or zero)
    input  wire [        DEPTH-1:0] rel_oh,
    // Status
    output wire                     rob_empty
);

    localparam integer IDX_W = $clog2(DEPTH);

    initial begin
        if (DEPTH < 2 || (1 << IDX_W) != DEPTH) begin
            $error("fl_rob_alloc: DEPTH must be a power of two, at least 2 (%m)");
            $finish;
        end
    end

    reg  [DEPTH-1:0] free_reg;
    reg  [DEPTH-1:0] free_next;
    reg              offer_valid_reg;
    reg  [IDX_W-1:0] offer_idx_reg;
    reg              empty_reg;
    wire [DEPTH-1:0] offer_oh;
    wire [DEPTH-1:0] free_but_offer;
    wire [IDX_W-1:0] first_idx;
    wire             first_valid;
    wire [IDX_W-1:0] second_idx;
    wire             second_valid;
    wire             take;
    integer          e;

    assign take = rob_alloc && offer_valid_reg;

    genvar ge;
    generate
        for (ge = 0; ge < DEPTH; ge = ge + 1) begin : g_offer
            assign offer_oh[ge] = offer_idx_reg == ge[IDX_W-1:0];
        end
    endgenerate

    assign free_but_offer = free_reg & ~offer_oh;

    fl_lzc #(
        .N(DEPTH)
    ) u_first (
        .in   (free_reg),
        .cnt  (first_idx),
        .valid(first_valid)
    );

    fl_lzc #(
        .N(DEPTH)
    ) u_second (
        .in   (free_but_offer),
        .cnt  (second_idx),
        .valid(second_valid)
    );

    always @* begin
        for (e = 0; e < DEPTH; e = e + 1) begin
            free_next[e] = (free_reg[e] && !(take && offer_oh[e])) || rel_oh[e];
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            free_reg        <= {DEPTH{1'b1}};
            offer_valid_reg <= 1'b0;
            offer_idx_reg   <= {IDX_W{1'b0}};
            empty_reg       <= 1'b1;
        end else begin
            free_reg        <= free_next;
            offer_valid_reg <= take ? second_valid : first_valid;
            offer_idx_reg   <= take ? second_idx : first_idx;
            empty_reg       <= free_next == {DEPTH{1'b1}};
        end
    end

    assign rob_alloc_valid = offer_valid_reg;
    assign rob_alloc_idx   = offer_idx_reg;
    assign rob_empty       = empty_reg;

endmodule
