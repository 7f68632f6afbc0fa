// fl_arb_rr: round-robin arbiter with grant lock-in, thermometer-mask structure.
//
// gnt is one-hot and combinational from req and the priority mask register;
// gnt_valid is |req and gnt_idx is the binary index of gnt. ack means the current
// grant was taken this cycle: the mask then moves past the granted requester, so
// it has the lowest priority next. While a grant is not acked the mask moves to
// start at the granted requester, so the grant is stable while its request stays
// and ack is low (lock-in); if the request drops, arbitration resumes from it.
// Fairness: a requester that holds its request is granted within N-1 acks to
// others. ack with gnt_valid low is a usage error (the mask then restarts at 0).
// Structure: two fixed-priority picks (fl_arb_prio: prefix-OR trees), one on
// req & mask and one on req, and a prefix-OR (fl_prefix_or) of the grant for the
// next mask; about 3*$clog2(N) gate levels from req to the mask register.
// Reset: the mask starts at requester 0.
module fl_arb_rr #(
    parameter integer N = 4
) (
    input  wire                                    clk,
    input  wire                                    rst,
    // Requests
    input  wire [                           N-1:0] req,
    // Grant taken this cycle
    input  wire                                    ack,
    // Grant
    output wire [                           N-1:0] gnt,
    output wire                                    gnt_valid,
    output wire [((N > 1) ? $clog2(N) : 1) - 1:0] gnt_idx
);

    localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;

    initial begin
        if ((N < 1) || (N > 64)) begin
            $error("fl_arb_rr: N must be in 1..64");
            $finish;
        end
    end

    // mask_reg[i] = 1: requester i is at or after the round-robin start position.
    reg  [    N-1:0] mask_reg;
    reg  [    N-1:0] mask_next;
    wire [    N-1:0] req_masked;
    wire [    N-1:0] gnt_masked;
    wire             valid_masked;
    wire [IDX_W-1:0] idx_masked;
    wire [    N-1:0] gnt_any;
    wire [IDX_W-1:0] idx_any;
    wire [    N-1:0] gnt_at_or_above;
    wire [    N-1:0] gnt_above;

    assign req_masked = req & mask_reg;

    fl_arb_prio #(
        .N(N)
    ) u_pick_masked (
        .req      (req_masked),
        .gnt      (gnt_masked),
        .gnt_valid(valid_masked),
        .gnt_idx  (idx_masked)
    );

    fl_arb_prio #(
        .N(N)
    ) u_pick_any (
        .req      (req),
        .gnt      (gnt_any),
        .gnt_valid(gnt_valid),
        .gnt_idx  (idx_any)
    );

    // Wrap to the lowest requester when none is at or after the start position.
    assign gnt     = valid_masked ? gnt_masked : gnt_any;
    assign gnt_idx = valid_masked ? idx_masked : idx_any;

    // Thermometer masks of the grant: at or above it, and strictly above it.
    fl_prefix_or #(
        .N(N)
    ) u_gnt_thermo (
        .in (gnt),
        .out(gnt_at_or_above)
    );

    assign gnt_above = gnt_at_or_above & ~gnt;

    always @* begin
        mask_next = mask_reg;
        if (ack) begin
            mask_next = gnt_above;
        end else if (gnt_valid) begin
            mask_next = gnt_at_or_above;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            mask_reg <= {N{1'b1}};
        end else begin
            mask_reg <= mask_next;
        end
    end

endmodule
