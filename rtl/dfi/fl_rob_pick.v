// fl_rob_pick: release pick of the read reorder buffer, at most one line per cycle.
//
// Candidates: the releasable stored entries, and the line arriving from the DFI datapath this
// cycle when its entry is the head of its {requester, ID} (bypass). A requester takes part
// while its rsp_ready is high. Round robin over the requesters (fl_arb_rr, advanced on every
// pick), and for each requester the lowest releasable stored entry, picked in parallel by a
// prefix-OR tree (fl_arb_prio); the winner's stored entry is preferred over its bypass line
// (it is older). Outputs are combinational; the caller registers the release.
// Handshake: none (the caller applies every pick in the cycle it is made).
module fl_rob_pick #(
    parameter integer DEPTH = 64,
    parameter integer NREQ  = 7
) (
    input  wire                            clk,
    input  wire                            rst,
    // Stored candidates and their requesters
    input  wire [               DEPTH-1:0] ent_rel_ok,
    input  wire [DEPTH*$clog2(NREQ)-1:0]   ent_req,
    // Bypass candidate (arriving line)
    input  wire                            byp_valid,
    input  wire [       $clog2(NREQ)-1:0]  byp_req,
    // Requesters that can take a line
    input  wire [                NREQ-1:0] rsp_ready,
    // Pick
    output wire                            pick_valid,
    output wire [                NREQ-1:0] pick_req_oh,  // requester served (one-hot)
    output wire                            pick_store,   // a stored entry (else the bypass)
    output wire [               DEPTH-1:0] pick_oh,      // stored entry (one-hot, if store)
    output wire [      $clog2(DEPTH)-1:0]  pick_idx      // stored entry index (if store)
);

    localparam integer IDX_W = $clog2(DEPTH);
    localparam integer REQ_W = $clog2(NREQ);

    initial begin
        if (DEPTH < 2 || (1 << IDX_W) != DEPTH) begin
            $error("fl_rob_pick: DEPTH must be a power of two, at least 2 (%m)");
            $finish;
        end
        if (NREQ < 2 || NREQ > 16) begin
            $error("fl_rob_pick: NREQ must be 2..16 (%m)");
            $finish;
        end
    end

    wire [      NREQ-1:0] any_store;
    wire [      NREQ-1:0] arb_req;
    wire [      NREQ-1:0] win_oh;
    wire                  win_valid;
    wire [     REQ_W-1:0] win_idx;
    wire [NREQ*DEPTH-1:0] first_oh;
    wire [NREQ*IDX_W-1:0] first_idx;
    reg  [     DEPTH-1:0] sel_oh;
    reg  [     IDX_W-1:0] sel_idx;
    integer               r;

    genvar gr;
    genvar ge;
    generate
        for (gr = 0; gr < NREQ; gr = gr + 1) begin : g_req
            wire [DEPTH-1:0] cand;
            for (ge = 0; ge < DEPTH; ge = ge + 1) begin : g_entry
                assign cand[ge] = ent_rel_ok[ge] && (ent_req[ge*REQ_W+:REQ_W] == gr[REQ_W-1:0]);
            end

            fl_arb_prio #(
                .N(DEPTH)
            ) u_first (
                .req      (cand),
                .gnt      (first_oh[gr*DEPTH+:DEPTH]),
                .gnt_valid(any_store[gr]),
                .gnt_idx  (first_idx[gr*IDX_W+:IDX_W])
            );

            assign arb_req[gr] = rsp_ready[gr] &&
                (any_store[gr] || (byp_valid && (byp_req == gr[REQ_W-1:0])));
        end
    endgenerate

    fl_arb_rr #(
        .N(NREQ)
    ) u_rr (
        .clk      (clk),
        .rst      (rst),
        .req      (arb_req),
        .ack      (win_valid),
        .gnt      (win_oh),
        .gnt_valid(win_valid),
        .gnt_idx  (win_idx)
    );

    // Stored entry of the winning requester.
    always @* begin
        sel_oh  = {DEPTH{1'b0}};
        sel_idx = {IDX_W{1'b0}};
        for (r = 0; r < NREQ; r = r + 1) begin
            if (win_idx == r[REQ_W-1:0]) begin
                sel_oh  = first_oh[r*DEPTH+:DEPTH];
                sel_idx = first_idx[r*IDX_W+:IDX_W];
            end
        end
    end

    assign pick_valid  = win_valid;
    assign pick_req_oh = win_oh;
    assign pick_store  = (win_oh & any_store) != {NREQ{1'b0}};
    assign pick_oh     = sel_oh;
    assign pick_idx    = sel_idx;

endmodule
