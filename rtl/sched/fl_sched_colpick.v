`include "fl_defs.vh"

// fl_sched_colpick: second scheduler stage, column side, combinational: picks the column
// command for the next cycle from the read- and the write-queue candidates.
// Order: the highest class present (urgent reads, then aged entries, then the others); within
// it, in adaptive mode, the most preferred available command type of the active history table
// (better[u*8+t]: type u is preferred over type t); then the oldest entry of each queue; the
// write queue's when the read queue has none or writes are being served.
// Latency: combinational; fl_sched registers the result as the command bus.
module fl_sched_colpick #(
    parameter integer RQ     = 32,
    parameter integer WQ     = 32,
    parameter integer BANK_W = 5,
    parameter integer BG_W   = 2,
    parameter integer BA_W   = 2,
    parameter integer COL_W  = 10,
    parameter integer ROB_W  = 6,
    parameter integer TAG_W  = 7
) (
    // ---------------------------------------------------------------- read queue
    input  wire [             RQ-1:0] rc_rdy,
    input  wire [             RQ-1:0] rc_urg,
    input  wire [             RQ-1:0] rc_aged,
    input  wire [             RQ-1:0] rc_ap,
    input  wire [ RQ*`FL_PHASE_W-1:0] rc_ph,
    input  wire [             RQ-1:0] rc_h1,
    input  wire [             RQ-1:0] rc_h2,
    input  wire [             RQ-1:0] rc_miss,
    input  wire [             RQ-1:0] rq_valid,
    input  wire [      RQ*BANK_W-1:0] rq_bank,
    input  wire [       RQ*COL_W-1:0] rq_col,
    input  wire [       RQ*ROB_W-1:0] rq_tag,
    input  wire [          RQ*RQ-1:0] rq_older,
    // ---------------------------------------------------------------- write queue
    input  wire [             WQ-1:0] wc_rdy,
    input  wire [             WQ-1:0] wc_aged,
    input  wire [             WQ-1:0] wc_rd,
    input  wire [             WQ-1:0] wc_ap,
    input  wire [ WQ*`FL_PHASE_W-1:0] wc_ph,
    input  wire [             WQ-1:0] wc_h1,
    input  wire [             WQ-1:0] wc_h2,
    input  wire [             WQ-1:0] wc_miss,
    input  wire [             WQ-1:0] wq_valid,
    input  wire [             WQ-1:0] wq_block,
    input  wire [             WQ-1:0] wq_fill,
    input  wire [      WQ*BANK_W-1:0] wq_bank,
    input  wire [       WQ*COL_W-1:0] wq_col,
    input  wire [          WQ*WQ-1:0] wq_older,
    // ---------------------------------------------------------------- command bus now
    input  wire                       bus_col_valid,
    input  wire                       bus_col_write,
    input  wire [         BANK_W-1:0] bus_col_bank,
    input  wire                       bus_col_rq,
    input  wire [     $clog2(RQ)-1:0] bus_col_rq_idx,
    input  wire                       bus_col_wq,
    input  wire [     $clog2(WQ)-1:0] bus_col_wq_idx,
    input  wire                       bus_row_valid,
    input  wire                       bus_row_rank_cmd,
    input  wire [         BANK_W-1:0] bus_row_bank,
    input  wire [                1:0] ob_ok,
    input  wire [  2*`FL_PHASE_W-1:0] ob_ph,
    // ---------------------------------------------------------------- history, control
    input  wire                       last_rank,
    input  wire [           BG_W-1:0] last_bg,
    input  wire [               63:0] better,
    input  wire                       mode_adaptive,
    input  wire                       mode_inorder,
    input  wire                       side_wr,
    input  wire [                1:0] rank_block,
    input  wire                       go,
    // ---------------------------------------------------------------- picked command
    output wire                       p_valid,
    output wire                       p_wq,        // from the write queue
    output wire [     $clog2(RQ)-1:0] p_rq_idx,
    output wire [     $clog2(WQ)-1:0] p_wq_idx,
    output wire                       p_write,
    output wire                       p_fill,
    output wire [         BANK_W-1:0] p_bank,
    output wire [          COL_W-1:0] p_col,
    output wire [          TAG_W-1:0] p_tag,
    output wire [    `FL_PHASE_W-1:0] p_phase,
    output wire                       p_ap,
    output wire                       p_miss
);

    localparam integer WIW = $clog2(WQ);
    localparam integer PH_W = `FL_PHASE_W;

    initial begin
        if ((TAG_W < ROB_W + 1) || (TAG_W < WIW + 1)) begin
            $error("fl_sched_colpick: TAG_W too small for ROB_W and the write queue (%m)");
            $finish;
        end
    end

    wire [23:0] avail_r;
    wire [23:0] avail_w;
    wire [23:0] avail = avail_r | avail_w;

    // ------------------------------------------------------------------ class, then type
    wire any_u = |avail[0+:8];
    wire any_a = |avail[8+:8];
    wire [2:0] best_cls = any_u ? 3'b001 : (any_a ? 3'b010 : 3'b100);
    wire [7:0] av = any_u ? avail[0+:8] : (any_a ? avail[8+:8] : avail[16+:8]);
    wire [7:0] best_hist;
    genvar t;
    genvar u;
    generate
        for (t = 0; t < 8; t = t + 1) begin : g_type
            wire [7:0] beats_t;
            for (u = 0; u < 8; u = u + 1) begin : g_other
                assign beats_t[u] = better[u*8+t];
            end
            assign best_hist[t] = av[t] && !(|(av & beats_t));
        end
    endgenerate
    wire [7:0] best_type = mode_adaptive ? best_hist : 8'hFF;

    // ------------------------------------------------------------------ per queue
    wire r_valid;
    wire [BANK_W-1:0] r_bank;
    wire [COL_W-1:0] r_col;
    wire [ROB_W-1:0] r_rob;
    wire [PH_W-1:0] r_phase;
    wire r_ap;
    wire r_miss;
    /* verilator lint_off UNUSEDSIGNAL */
    // Read-queue entries are always reads.
    wire r_rd;
    /* verilator lint_on UNUSEDSIGNAL */
    wire w_valid;
    wire [BANK_W-1:0] w_bank;
    wire [COL_W-1:0] w_col;
    /* verilator lint_off UNUSEDSIGNAL */
    // The write queue has no tag of its own: its tag is the entry index.
    wire w_tag_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [PH_W-1:0] w_phase;
    wire w_ap;
    wire w_rd;
    wire w_miss;

    fl_sched_colq #(
        .N     (RQ),
        .BANK_W(BANK_W),
        .BG_W  (BG_W),
        .BA_W  (BA_W),
        .COL_W (COL_W),
        .TW    (ROB_W)
    ) u_rq (
        .c_rdy           (rc_rdy),
        .c_urg           (rc_urg),
        .c_aged          (rc_aged),
        .c_rd            ({RQ{1'b1}}),
        .c_ap            (rc_ap),
        .c_ph            (rc_ph),
        .c_h1            (rc_h1),
        .c_h2            (rc_h2),
        .c_miss          (rc_miss),
        .q_valid         (rq_valid),
        .q_block         ({RQ{1'b0}}),
        .q_fill          ({RQ{1'b0}}),
        .q_bank          (rq_bank),
        .q_col           (rq_col),
        .q_tag           (rq_tag),
        .q_older         (rq_older),
        .bus_col_valid   (bus_col_valid),
        .bus_col_write   (bus_col_write),
        .bus_col_bank    (bus_col_bank),
        .bus_col_here    (bus_col_rq),
        .bus_col_idx     (bus_col_rq_idx),
        .bus_row_valid   (bus_row_valid),
        .bus_row_rank_cmd(bus_row_rank_cmd),
        .bus_row_bank    (bus_row_bank),
        .ob_ok           (ob_ok),
        .ob_ph           (ob_ph),
        .last_rank       (last_rank),
        .last_bg         (last_bg),
        .rank_block      (rank_block),
        .go              (go),
        .mode_inorder    (mode_inorder),
        .avail           (avail_r),
        .best_cls        (best_cls),
        .best_type       (best_type),
        .sel_valid       (r_valid),
        .sel_idx         (p_rq_idx),
        .sel_bank        (r_bank),
        .sel_col         (r_col),
        .sel_tag         (r_rob),
        .sel_phase       (r_phase),
        .sel_ap          (r_ap),
        .sel_rd          (r_rd),
        .sel_miss        (r_miss)
    );

    fl_sched_colq #(
        .N     (WQ),
        .BANK_W(BANK_W),
        .BG_W  (BG_W),
        .BA_W  (BA_W),
        .COL_W (COL_W),
        .TW    (1)
    ) u_wq (
        .c_rdy           (wc_rdy),
        .c_urg           ({WQ{1'b0}}),
        .c_aged          (wc_aged),
        .c_rd            (wc_rd),
        .c_ap            (wc_ap),
        .c_ph            (wc_ph),
        .c_h1            (wc_h1),
        .c_h2            (wc_h2),
        .c_miss          (wc_miss),
        .q_valid         (wq_valid),
        .q_block         (wq_block),
        .q_fill          (wq_fill),
        .q_bank          (wq_bank),
        .q_col           (wq_col),
        .q_tag           ({WQ{1'b0}}),
        .q_older         (wq_older),
        .bus_col_valid   (bus_col_valid),
        .bus_col_write   (bus_col_write),
        .bus_col_bank    (bus_col_bank),
        .bus_col_here    (bus_col_wq),
        .bus_col_idx     (bus_col_wq_idx),
        .bus_row_valid   (bus_row_valid),
        .bus_row_rank_cmd(bus_row_rank_cmd),
        .bus_row_bank    (bus_row_bank),
        .ob_ok           (ob_ok),
        .ob_ph           (ob_ph),
        .last_rank       (last_rank),
        .last_bg         (last_bg),
        .rank_block      (rank_block),
        .go              (go),
        .mode_inorder    (mode_inorder),
        .avail           (avail_w),
        .best_cls        (best_cls),
        .best_type       (best_type),
        .sel_valid       (w_valid),
        .sel_idx         (p_wq_idx),
        .sel_bank        (w_bank),
        .sel_col         (w_col),
        .sel_tag         (w_tag_unused),
        .sel_phase       (w_phase),
        .sel_ap          (w_ap),
        .sel_rd          (w_rd),
        .sel_miss        (w_miss)
    );

    // ------------------------------------------------------------------ queue choice
    wire use_wq = w_valid && (!r_valid || side_wr);
    wire [TAG_W-1:0] r_tag;
    wire [TAG_W-1:0] w_tag;
    // Read: ROB entry. Fill read: {1, write-buffer line}. Write: the write-buffer line.
    assign r_tag = {{(TAG_W - ROB_W) {1'b0}}, r_rob};
    assign w_tag = {w_rd, {(TAG_W - 1 - WIW) {1'b0}}, p_wq_idx};

    assign p_valid = r_valid || w_valid;
    assign p_wq    = use_wq;
    assign p_write = use_wq && !w_rd;
    assign p_fill  = use_wq && w_rd;
    assign p_bank  = use_wq ? w_bank : r_bank;
    assign p_col   = use_wq ? w_col : r_col;
    assign p_tag   = use_wq ? w_tag : r_tag;
    assign p_phase = use_wq ? w_phase : r_phase;
    assign p_ap    = use_wq ? w_ap : r_ap;
    assign p_miss  = use_wq ? w_miss : r_miss;

endmodule
