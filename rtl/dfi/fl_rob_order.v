// fl_rob_order: per-{requester, ID} order of the read reorder buffer entries.
//
// Each key has a linked list of its allocated entries in allocation order: per entry a valid,
// a complete (done) bit, a head bit (no older entry of the key is held), a tail bit and a next
// pointer. At allocation the new entry finds the tail of its key by one CAM compare over the
// entries (valid, tail, same key): it is linked behind it, or becomes head when there is none.
// A released entry passes the head to its next entry in the same cycle. An entry is releasable
// when valid, done and head. An entry released in the cycle a same-key entry is allocated
// behind it is not linked: the new entry is then head at once.
// Latency: all state changes take effect in the next cycle. No handshake (the caller
// allocates only free entries and releases only releasable ones, at most one per cycle).
module fl_rob_order #(
    parameter integer DEPTH = 64,
    parameter integer KEY_W = 11
) (
    input  wire                           clk,
    input  wire                           rst,
    // Allocation
    input  wire                           alloc_valid,
    input  wire [      $clog2(DEPTH)-1:0] alloc_idx,
    input  wire [              KEY_W-1:0] alloc_key,
    input  wire                           alloc_done,     // completes at allocation (DECERR)
    // Key of every entry (written by the caller at allocation)
    input  wire [        DEPTH*KEY_W-1:0] ent_key,
    // Completion: the entry's data is in the line RAM from the next cycle on
    input  wire [              DEPTH-1:0] done_set,
    // Release this cycle (one-hot or zero)
    input  wire [              DEPTH-1:0] rel_oh,
    // Entry state
    output wire [              DEPTH-1:0] ent_rel_ok,     // valid, done and head
    output wire [              DEPTH-1:0] ent_head_ok     // valid and head
);

    localparam integer IDX_W = $clog2(DEPTH);

    initial begin
        if (DEPTH < 2 || (1 << IDX_W) != DEPTH) begin
            $error("fl_rob_order: DEPTH must be a power of two, at least 2 (%m)");
            $finish;
        end
        if (KEY_W < 1) begin
            $error("fl_rob_order: KEY_W must be at least 1 (%m)");
            $finish;
        end
    end

    reg  [      DEPTH-1:0] valid_reg;
    reg  [      DEPTH-1:0] done_reg;
    reg  [      DEPTH-1:0] head_reg;
    reg  [      DEPTH-1:0] tail_reg;
    reg  [DEPTH*IDX_W-1:0] next_reg;
    wire [      DEPTH-1:0] tail_match;
    wire [      DEPTH-1:0] link_here;
    wire                   prev_exists;
    wire [      DEPTH-1:0] alloc_oh;
    wire [      DEPTH-1:0] pass_oh;
    reg  [      IDX_W-1:0] rel_next;
    reg                    rel_tail;

    genvar ge;
    generate
        for (ge = 0; ge < DEPTH; ge = ge + 1) begin : g_entry
            // CAM compare: the current tail of the allocated entry's key.
            assign tail_match[ge] = valid_reg[ge] && tail_reg[ge] &&
                (ent_key[ge*KEY_W+:KEY_W] == alloc_key);
            assign alloc_oh[ge]   = alloc_valid && (alloc_idx == ge[IDX_W-1:0]);
            assign pass_oh[ge]    = (rel_oh != {DEPTH{1'b0}}) && !rel_tail &&
                (rel_next == ge[IDX_W-1:0]);
        end
    endgenerate

    // A tail released this cycle takes no successor.
    assign link_here   = tail_match & ~rel_oh;
    assign prev_exists = link_here != {DEPTH{1'b0}};

    // Next pointer and tail bit of the released entry (AND-OR select by the one-hot).
    always @* begin : p_rel
        integer e;
        rel_next = {IDX_W{1'b0}};
        rel_tail = 1'b0;
        for (e = 0; e < DEPTH; e = e + 1) begin
            rel_next = rel_next | (next_reg[e*IDX_W+:IDX_W] & {IDX_W{rel_oh[e]}});
            rel_tail = rel_tail | (tail_reg[e] && rel_oh[e]);
        end
    end

    always @(posedge clk) begin : p_state
        integer e;
        if (rst) begin
            valid_reg <= {DEPTH{1'b0}};
            done_reg  <= {DEPTH{1'b0}};
            head_reg  <= {DEPTH{1'b0}};
            tail_reg  <= {DEPTH{1'b0}};
        end else begin
            for (e = 0; e < DEPTH; e = e + 1) begin
                if (alloc_oh[e]) begin
                    valid_reg[e] <= 1'b1;
                    done_reg[e]  <= alloc_done;
                    head_reg[e]  <= !prev_exists;
                    tail_reg[e]  <= 1'b1;
                end else if (rel_oh[e]) begin
                    valid_reg[e] <= 1'b0;
                    done_reg[e]  <= 1'b0;
                    head_reg[e]  <= 1'b0;
                    tail_reg[e]  <= 1'b0;
                end else begin
                    if (done_set[e]) begin
                        done_reg[e] <= 1'b1;
                    end
                    if (pass_oh[e]) begin
                        head_reg[e] <= 1'b1;
                    end
                    if (alloc_valid && link_here[e]) begin
                        tail_reg[e] <= 1'b0;
                    end
                end
            end
        end
    end

    // The next pointer is meaningful only while the tail bit is clear.
    always @(posedge clk) begin : p_next
        integer e;
        for (e = 0; e < DEPTH; e = e + 1) begin
            if (alloc_valid && link_here[e]) begin
                next_reg[e*IDX_W+:IDX_W] <= alloc_idx;
            end
        end
    end

    assign ent_rel_ok  = valid_reg & done_reg & head_reg;
    assign ent_head_ok = valid_reg & head_reg;

endmodule
