// fl_rob: read reorder buffer. DEPTH line entries, allocated at the arbiter's grant, completed
// by DRAM read data (rd_*), by forwarded write-buffer data (fwd_*) or at allocation (DECERR,
// zero data), and released in {requester, AXI ID} allocation order, one line per cycle.
// Latency: a line released in cycle t is presented in cycle t+1 (rsp_valid). A stored line is
// releasable from the cycle after its data is written; an arriving line (rd_valid in cycle t)
// whose entry is the head of its ID is released in t itself, bypassing the RAM, so rd_valid to
// rsp_valid is one cycle. Forwards pass through a 6-entry FIFO into the RAM in cycles without
// an arriving DRAM line; the FIFO's head line is also released from the FIFO itself when its
// entry is the head of its ID (forward bypass), so a forward never waits for a gap in the DRAM
// lines, which hold the RAM's single write port in every cycle they come.
// Handshakes: rob_alloc takes the offered entry (rob_alloc_valid, rob_alloc_idx, registered);
// the grant (a_rd_valid) follows one cycle later with that index. rsp_valid[p] is a push with
// no back-pressure: the ROB picks a line for requester p only while rsp_ready[p] is high, so
// rsp_ready[p] in cycle t must guarantee room for the line presented in t and one more.
// fwd_credit is high while the FIFO has room for every forward the buffer may have accepted
// and not yet delivered (two cycles from acceptance to fwd_valid).
// Release order: round robin over the requesters, the oldest releasable line (grant order) of
// the winner. Structure: fl_rob_alloc (free list), fl_rob_order (per-ID linked lists),
// fl_age_matrix (allocation order), fl_rob_pick (release pick), fl_ram_1r1w (line data),
// fl_fifo_sync (forward FIFO).
module fl_rob #(
    parameter integer DEPTH    = 64,
    parameter integer NREQ     = 7,
    parameter integer AXI_ID_W = 8,
    parameter integer META_W   = 17,
    parameter integer LINE_W   = 512
) (
    input  wire                          clk,
    input  wire                          rst,
    // ---------------------------------------------------------------- allocation (arbiter)
    output wire                          rob_alloc_valid,
    output wire [     $clog2(DEPTH)-1:0] rob_alloc_idx,
    input  wire                          rob_alloc,
    input  wire                          a_rd_valid,
    input  wire [      $clog2(NREQ)-1:0] a_rd_req,
    input  wire [          AXI_ID_W-1:0] a_rd_id,
    input  wire [            META_W-1:0] a_rd_meta,
    input  wire                          a_rd_decerr,
    input  wire [     $clog2(DEPTH)-1:0] a_rd_rob_idx,
    // ---------------------------------------------------------------- DRAM read data
    input  wire                          rd_valid,
    input  wire [     $clog2(DEPTH)-1:0] rd_rob_idx,
    input  wire [            LINE_W-1:0] rd_data,
    input  wire [                   7:0] rd_uerr,
    input  wire                          rd_cerr,
    // ---------------------------------------------------------------- forwarded data
    input  wire                          fwd_valid,
    input  wire [     $clog2(DEPTH)-1:0] fwd_rob_idx,
    input  wire [            LINE_W-1:0] fwd_data,
    input  wire [                   7:0] fwd_uerr,       // per word, as rd_uerr (poison)
    output wire                          fwd_credit,
    // ---------------------------------------------------------------- responses
    output wire [              NREQ-1:0] rsp_valid,
    input  wire [              NREQ-1:0] rsp_ready,
    output wire [            LINE_W-1:0] rsp_data,
    output wire [          AXI_ID_W-1:0] rsp_id,
    output wire [            META_W-1:0] rsp_meta,
    output wire [                   7:0] rsp_uerr,
    output wire                          rsp_decerr,
    output wire                          rsp_cerr,
    // ---------------------------------------------------------------- status
    output wire                          rob_empty
);

    localparam integer IDX_W = $clog2(DEPTH);
    localparam integer REQ_W = $clog2(NREQ);
    localparam integer KEY_W = REQ_W + AXI_ID_W;
    localparam integer WORDS = 8;
    // Forward FIFO, sized from the credit loop. FWD_LAT: cycles from a forward's acceptance
    // by the write buffer to its fwd_valid (accepted in a, fwd_valid in a+2, registered;
    // doc/units/wbuf.rst, "Latency"). The credit is high while at most FWD_SLACK lines are
    // held: while DRAM lines hold the RAM's write port, held lines leave only by the forward
    // bypass, and the slack lets forwards queue behind a head that waits for its ID. On top of
    // those, the FIFO takes the forwards accepted and not yet delivered: FWD_LAT earlier
    // cycles' and this cycle's.
    localparam integer FWD_LAT = 2;
    localparam integer FWD_SLACK = 3;
    localparam integer FWD_DEPTH = FWD_SLACK + FWD_LAT + 1;
    localparam integer FWD_W = IDX_W + WORDS + LINE_W;
    localparam integer FWD_LVL_W = $clog2(FWD_DEPTH + 1);
    localparam integer FWD_MAX_I = FWD_DEPTH - FWD_LAT - 1;
    localparam [FWD_LVL_W-1:0] FWD_LEVEL_MAX = FWD_MAX_I[FWD_LVL_W-1:0];

    // Requester of the entry selected by a one-hot (zero for none): AND-OR over the entries.
    function [REQ_W-1:0] req_of;
        input [DEPTH*REQ_W-1:0] reqs;
        input [DEPTH-1:0] oh;
        integer e;
        begin
            req_of = {REQ_W{1'b0}};
            for (e = 0; e < DEPTH; e = e + 1) begin
                req_of = req_of | (reqs[e*REQ_W+:REQ_W] & {REQ_W{oh[e]}});
            end
        end
    endfunction

    initial begin
        if (DEPTH < 2 || DEPTH > 64 || (1 << IDX_W) != DEPTH) begin
            $error("fl_rob: DEPTH must be a power of two in 2..64 (%m)");
            $finish;
        end
        if (NREQ < 2 || NREQ > 16) begin
            $error("fl_rob: NREQ must be 2..16 (%m)");
            $finish;
        end
        if (AXI_ID_W < 1 || META_W < 1) begin
            $error("fl_rob: AXI_ID_W and META_W must be at least 1 (%m)");
            $finish;
        end
        if (LINE_W < WORDS || (LINE_W % WORDS) != 0) begin
            $error("fl_rob: LINE_W must be a multiple of 8 (%m)");
            $finish;
        end
    end

    // ---------------------------------------------------------------- entry fields
    // Written at allocation; the error flags are cleared there and set by the DRAM line or
    // the forward (a forward carries the buffer's poison flags and no corrected error).
    reg  [   DEPTH*REQ_W-1:0] req_reg;
    reg  [DEPTH*AXI_ID_W-1:0] id_reg;
    reg  [  DEPTH*META_W-1:0] meta_reg;
    reg  [         DEPTH-1:0] decerr_reg;
    reg  [   DEPTH*WORDS-1:0] uerr_reg;
    reg  [         DEPTH-1:0] cerr_reg;
    wire [         DEPTH-1:0] alloc_oh;
    wire [         DEPTH-1:0] rd_oh;
    wire [         DEPTH-1:0] rd_store_oh;
    wire [         DEPTH-1:0] fwd_oh;
    wire [         DEPTH-1:0] fwd_store_oh;
    wire [         WORDS-1:0] fwd_head_uerr;

    genvar ge;
    generate
        for (ge = 0; ge < DEPTH; ge = ge + 1) begin : g_dec
            assign alloc_oh[ge] = a_rd_valid && (a_rd_rob_idx == ge[IDX_W-1:0]);
            assign rd_oh[ge]    = rd_valid && (rd_rob_idx == ge[IDX_W-1:0]);
        end
    endgenerate

    always @(posedge clk) begin : p_fields
        integer e;
        for (e = 0; e < DEPTH; e = e + 1) begin
            if (alloc_oh[e]) begin
                req_reg[e*REQ_W+:REQ_W]          <= a_rd_req;
                id_reg[e*AXI_ID_W+:AXI_ID_W]     <= a_rd_id;
                meta_reg[e*META_W+:META_W]       <= a_rd_meta;
                decerr_reg[e]                    <= a_rd_decerr;
                uerr_reg[e*WORDS+:WORDS]         <= {WORDS{1'b0}};
                cerr_reg[e]                      <= 1'b0;
            end else if (rd_store_oh[e]) begin
                uerr_reg[e*WORDS+:WORDS]         <= rd_uerr;
                cerr_reg[e]                      <= rd_cerr;
            end else if (fwd_store_oh[e]) begin
                uerr_reg[e*WORDS+:WORDS]         <= fwd_head_uerr;
                cerr_reg[e]                      <= 1'b0;
            end
        end
    end

    // ---------------------------------------------------------------- forward FIFO
    // Drains into the line RAM in cycles without an arriving DRAM line (which has the write
    // port every cycle it comes), or leaves by the forward bypass (pick_fbp). With both in one
    // cycle the RAM write is harmless: the released entry is not marked complete.
    // Read only by the bound checker (fl_rob_rel_chk): the credit keeps every forward taken.
    /* verilator lint_off UNUSEDSIGNAL */
    wire                 fwd_ready;
    /* verilator lint_on UNUSEDSIGNAL */
    wire                 fwd_head_valid;
    wire                 fwd_wr;
    wire                 pick_fbp;
    wire [    FWD_W-1:0] fwd_head;
    wire [FWD_LVL_W-1:0] fwd_level;
    wire [    IDX_W-1:0] fwd_head_idx;
    wire [    DEPTH-1:0] fwd_head_oh;
    wire                 fbp_valid;
    wire [   LINE_W-1:0] fwd_head_data;

    assign fwd_wr = fwd_head_valid && !rd_valid;

    // The ROB index (top IDX_W bits) is decoded into fwd_head_oh: its storage is reset, so the
    // decode never reads an unwritten word while the FIFO is empty.
    fl_fifo_sync #(
        .WIDTH (FWD_W),
        .DEPTH (FWD_DEPTH),
        .CTRL_W(IDX_W)
    ) u_fwd_fifo (
        .clk    (clk),
        .rst    (rst),
        .s_valid(fwd_valid),
        .s_ready(fwd_ready),
        .s_data ({fwd_rob_idx, fwd_uerr, fwd_data}),
        .m_valid(fwd_head_valid),
        .m_ready(fwd_wr || pick_fbp),
        .m_data (fwd_head),
        .level  (fwd_level)
    );

    assign fwd_head_idx  = fwd_head[FWD_W-1-:IDX_W];
    assign fwd_head_uerr = fwd_head[LINE_W+:WORDS];
    assign fwd_head_data = fwd_head[LINE_W-1:0];
    // The credit is a compare of the registered level only: at most FWD_LEVEL_MAX lines held
    // leaves the FIFO not full, so the credit never promises room that fwd_ready refuses
    // (fl_rob_rel_chk: fwd_valid |-> fwd_ready). fwd_ready also carries the pop of this
    // cycle (m_ready), which depends on the arriving DRAM line and the release pick; keeping
    // it out of the credit keeps the read return off the write buffer's forward handshake.
    assign fwd_credit    = (fwd_level <= FWD_LEVEL_MAX);

    generate
        for (ge = 0; ge < DEPTH; ge = ge + 1) begin : g_fwd_dec
            assign fwd_head_oh[ge] = fwd_head_valid && (fwd_head_idx == ge[IDX_W-1:0]);
            assign fwd_oh[ge]      = fwd_wr && fwd_head_oh[ge];
        end
    endgenerate

    // ---------------------------------------------------------------- order and pick
    wire [DEPTH-1:0] ent_rel_ok;
    wire [DEPTH-1:0] ent_head_ok;
    wire [DEPTH-1:0] done_set;
    wire [DEPTH-1:0] rel_oh;
    wire             byp_valid;
    wire [REQ_W-1:0] byp_req;
    wire             pick_valid;
    wire [ NREQ-1:0] pick_req_oh;
    wire             pick_store;
    wire             pick_byp;
    wire [DEPTH-1:0] pick_oh;
    wire [IDX_W-1:0] pick_idx;

    // Arriving line: releasable at once when its entry is the head of its ID.
    assign byp_valid = (rd_oh & ent_head_ok) != {DEPTH{1'b0}};

    assign byp_req   = req_of(req_reg, rd_oh);

    // Forward bypass candidate: the FIFO's head line, when its entry is the head of its ID.
    wire [REQ_W-1:0] fbp_req = req_of(req_reg, fwd_head_oh);

    assign fbp_valid = (fwd_head_oh & ent_head_ok) != {DEPTH{1'b0}};

    // Allocation order of the entries (the grant order); stale rows of free entries are
    // masked by ent_rel_ok in the pick.
    wire [DEPTH*DEPTH-1:0] ent_older;
    /* verilator lint_off UNUSEDSIGNAL */
    wire [      DEPTH-1:0] age_oldest_unused;  // the global oldest pick is not used here
    /* verilator lint_on UNUSEDSIGNAL */

    fl_age_matrix #(
        .N(DEPTH)
    ) u_age (
        .clk        (clk),
        .rst        (rst),
        .alloc_valid(a_rd_valid),
        .alloc_idx  (a_rd_rob_idx),
        .req        ({DEPTH{1'b0}}),
        .oldest     (age_oldest_unused),
        .older      (ent_older)
    );

    fl_rob_pick #(
        .DEPTH(DEPTH),
        .NREQ (NREQ)
    ) u_pick (
        .clk        (clk),
        .rst        (rst),
        .ent_rel_ok (ent_rel_ok),
        .ent_req    (req_reg),
        .ent_older  (ent_older),
        .byp_valid  (byp_valid),
        .byp_req    (byp_req),
        .fbp_valid  (fbp_valid),
        .fbp_req    (fbp_req),
        .rsp_ready  (rsp_ready),
        .pick_valid (pick_valid),
        .pick_req_oh(pick_req_oh),
        .pick_store (pick_store),
        .pick_byp   (pick_byp),
        .pick_fbp   (pick_fbp),
        .pick_oh    (pick_oh),
        .pick_idx   (pick_idx)
    );

    assign rel_oh      = pick_store ? pick_oh :
                         pick_byp ? rd_oh :
                         pick_fbp ? fwd_head_oh : {DEPTH{1'b0}};
    // A bypassed line is released, not stored as complete (its RAM write is harmless).
    assign rd_store_oh = pick_byp ? {DEPTH{1'b0}} : rd_oh;
    // A forward released from the FIFO is not stored as complete either.
    assign fwd_store_oh = pick_fbp ? {DEPTH{1'b0}} : fwd_oh;
    assign done_set     = rd_store_oh | fwd_store_oh;

    wire [DEPTH*KEY_W-1:0] ent_key;

    generate
        for (ge = 0; ge < DEPTH; ge = ge + 1) begin : g_key
            assign ent_key[ge*KEY_W+:KEY_W] = {
                req_reg[ge*REQ_W+:REQ_W], id_reg[ge*AXI_ID_W+:AXI_ID_W]
            };
        end
    endgenerate

    fl_rob_order #(
        .DEPTH(DEPTH),
        .KEY_W(KEY_W)
    ) u_order (
        .clk        (clk),
        .rst        (rst),
        .alloc_valid(a_rd_valid),
        .alloc_idx  (a_rd_rob_idx),
        .alloc_key  ({a_rd_req, a_rd_id}),
        .alloc_done (a_rd_decerr),
        .ent_key    (ent_key),
        .done_set   (done_set),
        .rel_oh     (rel_oh),
        .ent_rel_ok (ent_rel_ok),
        .ent_head_ok(ent_head_ok)
    );

    fl_rob_alloc #(
        .DEPTH(DEPTH)
    ) u_alloc (
        .clk            (clk),
        .rst            (rst),
        .rob_alloc_valid(rob_alloc_valid),
        .rob_alloc_idx  (rob_alloc_idx),
        .rob_alloc      (rob_alloc),
        .rel_oh         (rel_oh),
        .rob_empty      (rob_empty)
    );

    // ---------------------------------------------------------------- line RAM
    wire [ IDX_W-1:0] ram_waddr;
    wire [LINE_W-1:0] ram_wdata;
    wire [LINE_W-1:0] ram_rdata;

    assign ram_waddr = rd_valid ? rd_rob_idx : fwd_head_idx;
    assign ram_wdata = rd_valid ? rd_data : fwd_head_data;

    fl_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(LINE_W)
    ) u_ram (
        .clk  (clk),
        .wen  (rd_valid || fwd_wr),
        .waddr(ram_waddr),
        .wdata(ram_wdata),
        .ren  (pick_store),
        .raddr(pick_idx),
        .rdata(ram_rdata)
    );

    // ---------------------------------------------------------------- response registers
    // Fields of the released entry (AND-OR select by its one-hot).
    reg [AXI_ID_W-1:0] sel_id;
    reg [  META_W-1:0] sel_meta;
    reg [   WORDS-1:0] sel_uerr;
    reg                sel_decerr;
    reg                sel_cerr;

    always @* begin : p_sel
        integer e;
        sel_id     = {AXI_ID_W{1'b0}};
        sel_meta   = {META_W{1'b0}};
        sel_uerr   = {WORDS{1'b0}};
        sel_decerr = 1'b0;
        sel_cerr   = 1'b0;
        for (e = 0; e < DEPTH; e = e + 1) begin
            sel_id     = sel_id | (id_reg[e*AXI_ID_W+:AXI_ID_W] & {AXI_ID_W{rel_oh[e]}});
            sel_meta   = sel_meta | (meta_reg[e*META_W+:META_W] & {META_W{rel_oh[e]}});
            sel_uerr   = sel_uerr | (uerr_reg[e*WORDS+:WORDS] & {WORDS{rel_oh[e]}});
            sel_decerr = sel_decerr | (decerr_reg[e] && rel_oh[e]);
            sel_cerr   = sel_cerr | (cerr_reg[e] && rel_oh[e]);
        end
    end

    reg [      NREQ-1:0] rsp_valid_reg;
    reg [  AXI_ID_W-1:0] rsp_id_reg;
    reg [    META_W-1:0] rsp_meta_reg;
    reg [     WORDS-1:0] rsp_uerr_reg;
    reg                  rsp_decerr_reg;
    reg                  rsp_cerr_reg;
    reg                  rsp_from_ram_reg;
    reg [    LINE_W-1:0] rsp_line_reg;
    wire                 from_ram;

    // A stored line comes from the RAM read issued with the pick; a bypassed line from
    // rd_data, a forward bypass line from the forward FIFO's head; a DECERR line is zero.
    assign from_ram = pick_store && !sel_decerr;

    always @(posedge clk) begin
        if (rst) begin
            rsp_valid_reg <= {NREQ{1'b0}};
        end else begin
            rsp_valid_reg <= pick_valid ? pick_req_oh : {NREQ{1'b0}};
        end
    end

    always @(posedge clk) begin
        if (pick_valid) begin
            rsp_id_reg       <= sel_id;
            rsp_meta_reg     <= sel_meta;
            rsp_uerr_reg     <= pick_store ? sel_uerr :
                                pick_byp ? rd_uerr : fwd_head_uerr;
            rsp_decerr_reg   <= sel_decerr;
            rsp_cerr_reg     <= pick_store ? sel_cerr : (pick_byp && rd_cerr);
            rsp_from_ram_reg <= from_ram;
        end
        if (pick_valid && !from_ram) begin
            rsp_line_reg <= pick_byp ? rd_data : pick_fbp ? fwd_head_data : {LINE_W{1'b0}};
        end
    end

    assign rsp_valid  = rsp_valid_reg;
    assign rsp_data   = rsp_from_ram_reg ? ram_rdata : rsp_line_reg;
    assign rsp_id     = rsp_id_reg;
    assign rsp_meta   = rsp_meta_reg;
    assign rsp_uerr   = rsp_uerr_reg;
    assign rsp_decerr = rsp_decerr_reg;
    assign rsp_cerr   = rsp_cerr_reg;

endmodule
