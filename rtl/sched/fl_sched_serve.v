`include "fl_defs.vh"

// fl_sched_serve: served-queue choice of the scheduler (write drain and read/write turnaround).
// The write queue drains from wrq_count >= cfg_wr_hi_wm until wrq_count <= cfg_wr_lo_wm; the
// arbiter refills the write queue while it drains, so one drain issues at most hi - lo WRs, and
// a drain that ends on that budget is followed by a read turn of as many RDs (or until no read
// is available). A full write queue drains at once (the arbiter grants no write until a line is
// free). Writes are also served when no read is available, and in in-order mode when the oldest
// available write is aged; in that mode an aged oldest read with a write head that is not aged
// takes the turn back. Adaptive mode serves both queues while the write queue is above the low
// watermark and no drain is under way.
// Latency: the WR and RD counts are taken from the command bus of cycle t (bus_wr_issue without
// bus_col_fill, bus_rd_issue); the served queue is registered at the end of t and steers both
// scheduler stages from t + 1. Availability and head-aged inputs are stage-1 results of t.
// Handshakes: none (levels and per-cycle pulses).
module fl_sched_serve #(
    parameter integer WRQ_DEPTH = 32
) (
    input  wire                         clk,
    input  wire                         rst,
    // ---------------------------------------------------------------- configuration
    input  wire                         mode_inorder,
    input  wire                         mode_adaptive,
    input  wire [                  7:0] cfg_wr_hi_wm,
    input  wire [                  7:0] cfg_wr_lo_wm,
    // ---------------------------------------------------------------- queue state
    input  wire [$clog2(WRQ_DEPTH):0]   wrq_count,
    input  wire                         rq_any_avail,    // a read entry may issue
    input  wire                         wq_any_avail,    // a write entry may issue
    input  wire                         rq_head_aged,    // oldest available read is aged
    input  wire                         wq_head_aged,    // oldest available write is aged
    // ---------------------------------------------------------------- command bus now
    input  wire                         bus_rd_issue,    // RD of a read-queue entry
    input  wire                         bus_wr_issue,    // column command of a write entry
    input  wire                         bus_col_fill,    // ... that is a fill RD
    // ---------------------------------------------------------------- served queue
    output wire                         side_wr,         // writes preferred (registered)
    output wire                         serve_rq,
    output wire                         serve_wq
);

    localparam integer WIW = $clog2(WRQ_DEPTH);
    localparam integer CNT_W = WIW + 1;

    initial begin
        if ((WRQ_DEPTH < 2) || (WRQ_DEPTH > 64) || ((1 << WIW) != WRQ_DEPTH)) begin
            $error("fl_sched_serve: WRQ_DEPTH must be a power of two in 2..64 (%m)");
            $finish;
        end
    end

    reg  drain_reg;
    reg  drain_next;
    reg  rd_turn_reg;
    reg  rd_turn_next;
    reg  [7:0] turn_cnt_reg;
    reg  [7:0] turn_cnt_next;
    reg  side_wr_reg;
    reg  both_reg;
    localparam [CNT_W+7:0] WRQ_FULL = WRQ_DEPTH[CNT_W+7:0];
    wire [CNT_W+7:0] count_x = {8'd0, wrq_count};
    wire [CNT_W+7:0] hi_x = {{CNT_W{1'b0}}, cfg_wr_hi_wm};
    wire [CNT_W+7:0] lo_x = {{CNT_W{1'b0}}, cfg_wr_lo_wm};
    wire [7:0] wm_gap = (cfg_wr_hi_wm > cfg_wr_lo_wm) ? (cfg_wr_hi_wm - cfg_wr_lo_wm) : 8'd1;
    wire wr_on_bus = bus_wr_issue && !bus_col_fill;

    // ------------------------------------------------------------------ drain and read turn
    always @* begin
        drain_next    = drain_reg;
        rd_turn_next  = rd_turn_reg;
        turn_cnt_next = turn_cnt_reg;
        if (drain_reg) begin
            if (wr_on_bus) begin
                turn_cnt_next = turn_cnt_reg + 8'd1;
            end
            if (count_x <= lo_x) begin
                drain_next    = 1'b0;
                turn_cnt_next = 8'd0;
            end else if (wr_on_bus && ((turn_cnt_reg + 8'd1) >= wm_gap)) begin
                drain_next    = 1'b0;
                rd_turn_next  = 1'b1;
                turn_cnt_next = 8'd0;
            end
        end else begin
            if (rd_turn_reg && bus_rd_issue) begin
                turn_cnt_next = turn_cnt_reg + 8'd1;
            end
            if (rd_turn_reg && (!rq_any_avail ||
                                (bus_rd_issue && ((turn_cnt_reg + 8'd1) >= wm_gap)))) begin
                rd_turn_next  = 1'b0;
                turn_cnt_next = 8'd0;
            end
            if (((count_x >= hi_x) && !rd_turn_next) || (count_x >= WRQ_FULL)) begin
                drain_next    = 1'b1;
                rd_turn_next  = 1'b0;
                turn_cnt_next = 8'd0;
            end
        end
    end

    // ------------------------------------------------------------------ served queue
    wire side_wr_next = mode_inorder ?
        (wq_any_avail && (drain_reg || !rq_any_avail || wq_head_aged) &&
         !(rq_head_aged && !wq_head_aged)) :
        (wq_any_avail && (drain_reg || !rq_any_avail));
    wire both_next = mode_adaptive && wq_any_avail && rq_any_avail && !drain_reg &&
        (count_x > lo_x);

    always @(posedge clk) begin
        if (rst) begin
            drain_reg    <= 1'b0;
            rd_turn_reg  <= 1'b0;
            turn_cnt_reg <= 8'd0;
            side_wr_reg  <= 1'b0;
            both_reg     <= 1'b0;
        end else begin
            drain_reg    <= drain_next;
            rd_turn_reg  <= rd_turn_next;
            turn_cnt_reg <= turn_cnt_next;
            side_wr_reg  <= side_wr_next;
            both_reg     <= both_next;
        end
    end

    assign side_wr  = side_wr_reg;
    assign serve_rq = !side_wr_reg || both_reg;
    assign serve_wq = side_wr_reg || both_reg;

endmodule
