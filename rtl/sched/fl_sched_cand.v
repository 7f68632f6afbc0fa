`include "fl_defs.vh"

// fl_sched_cand: first stage of the command scheduler: the candidates of cycle t for the picks
// of t + 1. Per queue (fl_sched_queue): per command group the best column candidate, the
// in-order slots and per rank the best row candidate (ACT or PRE), with the wait counters
// advanced by the age-limit prescaler; the per-bank summaries of both queues (fl_sched_bsum);
// per rank the maintenance candidates (refresh, ZQ, power and init commands, fl_sched_maint)
// and the rank hold. Per rank it also forms the stop and live masks (rank_block or hold; some
// bank of the rank allows a command) and the urgent-read flag of the maintenance stage, and
// registers the write queue's "fill RD that a read waits on" flags (a long path across units;
// they steer class and eligibility only, so one cycle of age is harmless).
// Latency: inputs and the command bus of cycle t; every candidate and summary is registered at
// the end of t (doc/units/sched.rst, "Pipeline and latency").
// Handshakes: none (fixed pipeline); pwr_req and init_cmd are offered here as they come, their
// ready is the command bus of fl_sched_pick.
module fl_sched_cand #(
    parameter integer RDQ_DEPTH = 32,
    parameter integer WRQ_DEPTH = 32,
    parameter integer BANK_W    = 5,
    parameter integer NBANK     = 32,
    parameter integer BG_W      = 2,
    parameter integer BA_W      = 2,
    parameter integer NUM_RANKS = 2
) (
    input  wire                                  clk,
    input  wire                                  rst,
    // ---------------------------------------------------------------- configuration, control
    input  wire                                  mode_inorder,
    input  wire [                           7:0] cfg_sched_age_limit,
    input  wire                                  go,            // init done, no PHY update
    input  wire                                  serve_rq,      // read queue served
    input  wire                                  serve_wq,      // write queue served
    // ---------------------------------------------------------------- read queue
    input  wire [                 RDQ_DEPTH-1:0] rq_valid,
    input  wire [          RDQ_DEPTH*BANK_W-1:0] rq_bank,
    input  wire [                 RDQ_DEPTH-1:0] rq_hit,
    input  wire [                 RDQ_DEPTH-1:0] rq_urgent,
    input  wire [                 RDQ_DEPTH-1:0] rq_hiqos,
    input  wire [       RDQ_DEPTH*RDQ_DEPTH-1:0] rq_older,
    input  wire [                 RDQ_DEPTH-1:0] rq_act_hit,
    input  wire                                  rq_alloc_hit,
    input  wire [                    BANK_W-1:0] rq_alloc_bank,
    // ---------------------------------------------------------------- write queue
    input  wire [                 WRQ_DEPTH-1:0] wq_valid,
    input  wire [          WRQ_DEPTH*BANK_W-1:0] wq_bank,
    input  wire [                 WRQ_DEPTH-1:0] wq_hit,
    input  wire [                 WRQ_DEPTH-1:0] wq_block,
    input  wire [                 WRQ_DEPTH-1:0] wq_fill,
    input  wire [                 WRQ_DEPTH-1:0] wq_fill_rd,    // fill that a read waits on
    input  wire [                 WRQ_DEPTH-1:0] wq_hiqos,
    input  wire [       WRQ_DEPTH*WRQ_DEPTH-1:0] wq_older,
    input  wire [                 WRQ_DEPTH-1:0] wq_act_hit,
    input  wire                                  wq_alloc_hit,
    input  wire [                    BANK_W-1:0] wq_alloc_bank,
    // ---------------------------------------------------------------- fl_bank flags
    input  wire [                     NBANK-1:0] bank_open,
    input  wire [                     NBANK-1:0] bank_rd_ok,
    input  wire [                     NBANK-1:0] bank_wr_ok,
    input  wire [                     NBANK-1:0] bank_act_ok,
    input  wire [                     NBANK-1:0] bank_pre_ok,
    input  wire [                     NBANK-1:0] bank_rda_ok,
    input  wire                                  wra_ok,
    input  wire [                   NBANK*2-1:0] bank_pre_ph,
    input  wire [                 NUM_RANKS-1:0] rank_ref_ok,
    input  wire [                 NUM_RANKS-1:0] rank_mrs_ok,
    input  wire [                 NUM_RANKS-1:0] rank_zq_ok,
    input  wire [                 NUM_RANKS-1:0] rank_sr_ok,
    input  wire [                 NUM_RANKS-1:0] rank_pd_ok,
    // ---------------------------------------------------------------- refresh engine
    input  wire [                 NUM_RANKS-1:0] ref_req,
    input  wire [                 NUM_RANKS-1:0] ref_force,
    input  wire [                 NUM_RANKS-1:0] zq_req,
    // ---------------------------------------------------------------- power manager
    input  wire                                  pwr_req_valid,
    input  wire [            `FL_ROW_TYPE_W-1:0] pwr_req_type,
    input  wire                                  pwr_req_rank,
    input  wire [                 NUM_RANKS-1:0] rank_block,
    input  wire                                  upd_block,
    // ---------------------------------------------------------------- init sequencer
    input  wire                                  init_cmd_valid,
    input  wire [            `FL_ROW_TYPE_W-1:0] init_cmd_type,
    input  wire [                    BANK_W-1:0] init_cmd_bank,
    input  wire                                  init_done,
    // ---------------------------------------------------------------- command bus now
    input  wire                                  bus_col_valid,
    input  wire                                  bus_col_write,
    input  wire                                  bus_col_ap,
    input  wire                                  bus_col_fill,
    input  wire [                    BANK_W-1:0] bus_col_bank,
    input  wire                                  bus_rd_issue,  // RD of a read-queue entry
    input  wire [         $clog2(RDQ_DEPTH)-1:0] bus_rd_idx,
    input  wire                                  bus_wr_issue,  // WR or fill RD of a write
    input  wire [         $clog2(WRQ_DEPTH)-1:0] bus_wr_idx,
    input  wire                                  bus_row_valid,
    input  wire                                  bus_row_rank_cmd,
    input  wire [            `FL_ROW_TYPE_W-1:0] bus_row_type,
    input  wire [                    BANK_W-1:0] bus_row_bank,
    input  wire                                  bus_pwr_ack,
    input  wire                                  bus_init_ack,
    // Column after column two cycles apart (fl_sched_b2b): same group, other group, other rank
    input  wire [                           2:0] tb_ok,
    // ---------------------------------------------------------------- read queue candidates
    output wire [      (1 << (2 + BG_W))-1:0]    rg_valid,
    output wire [(1 << (2 + BG_W))*$clog2(RDQ_DEPTH)-1:0] rg_idx,
    output wire [ (1 << (2 + BG_W))*BA_W-1:0]    rg_ba,
    output wire [      (1 << (2 + BG_W))-1:0]    rg_aged,
    output wire [      (1 << (2 + BG_W))-1:0]    rg_hiqos,
    output wire [      (1 << (2 + BG_W))-1:0]    rg_miss,
    output wire [(1 << (2 + BG_W))*$clog2(RDQ_DEPTH)-1:0] rg_age,
    output wire [                           1:0] rio_valid,
    output wire [       2*$clog2(RDQ_DEPTH)-1:0] rio_idx,
    output wire [                  2*BANK_W-1:0] rio_bank,
    output wire [                           1:0] rio_ap,
    output wire [                           1:0] rio_miss,
    output wire [                 NUM_RANKS-1:0] rw_valid,
    output wire [               NUM_RANKS*3-1:0] rw_key,
    output wire [          NUM_RANKS*BANK_W-1:0] rw_bank,
    output wire [NUM_RANKS*$clog2(RDQ_DEPTH)-1:0] rw_idx,
    output wire [                 NUM_RANKS-1:0] rw_hiqos,
    output wire                                  rq_any_avail,
    output wire                                  rq_head_aged,
    // ---------------------------------------------------------------- write queue candidates
    output wire [      (1 << (2 + BG_W))-1:0]    wg_valid,
    output wire [(1 << (2 + BG_W))*$clog2(WRQ_DEPTH)-1:0] wg_idx,
    output wire [ (1 << (2 + BG_W))*BA_W-1:0]    wg_ba,
    output wire [      (1 << (2 + BG_W))-1:0]    wg_aged,
    output wire [      (1 << (2 + BG_W))-1:0]    wg_hiqos,
    output wire [      (1 << (2 + BG_W))-1:0]    wg_miss,
    output wire [(1 << (2 + BG_W))*$clog2(WRQ_DEPTH)-1:0] wg_age,
    output wire [                           1:0] wio_valid,
    output wire [       2*$clog2(WRQ_DEPTH)-1:0] wio_idx,
    output wire [                  2*BANK_W-1:0] wio_bank,
    output wire [                           1:0] wio_rd,
    output wire [                           1:0] wio_ap,
    output wire [                           1:0] wio_miss,
    output wire [                 NUM_RANKS-1:0] ww_valid,
    output wire [               NUM_RANKS*3-1:0] ww_key,
    output wire [          NUM_RANKS*BANK_W-1:0] ww_bank,
    output wire [NUM_RANKS*$clog2(WRQ_DEPTH)-1:0] ww_idx,
    output wire [                 NUM_RANKS-1:0] ww_rdcls,
    output wire [                 NUM_RANKS-1:0] ww_hiqos,
    output wire                                  wq_any_avail,
    output wire                                  wq_head_aged,
    output wire [                 WRQ_DEPTH-1:0] wq_rdcls,      // wq_fill_rd, registered
    // ---------------------------------------------------------------- bank summaries
    output wire [                   NBANK*2-1:0] bs_hit_cnt,
    output wire [                     NBANK-1:0] bs_conflict,
    // ---------------------------------------------------------------- maintenance candidates
    output wire [                 NUM_RANKS-1:0] m_valid,
    output wire [  NUM_RANKS*`FL_ROW_TYPE_W-1:0] m_type,
    output wire [                 NUM_RANKS-1:0] m_pwr,
    output wire                                  p_valid,
    output wire                                  i_valid,
    // ---------------------------------------------------------------- rank state
    output wire [                           1:0] rank_block2    // per rank; absent rank: 1
);

    localparam integer RIW = $clog2(RDQ_DEPTH);
    localparam integer WIW = $clog2(WRQ_DEPTH);

    initial begin
        if ((RDQ_DEPTH < 2) || (RDQ_DEPTH > 64) || ((1 << RIW) != RDQ_DEPTH) ||
            (WRQ_DEPTH < 2) || (WRQ_DEPTH > 64) || ((1 << WIW) != WRQ_DEPTH)) begin
            $error("fl_sched_cand: queue depths must be powers of two in 2..64 (%m)");
            $finish;
        end
        if ((NUM_RANKS < 1) || (NUM_RANKS > 2) || (NBANK != (1 << BANK_W))) begin
            $error("fl_sched_cand: NUM_RANKS must be 1 or 2, NBANK 2**BANK_W (%m)");
            $finish;
        end
    end

    // ------------------------------------------------------------------ rank masks
    wire [NUM_RANKS-1:0] rank_hold;
    wire [1:0] rank_stop2;
    wire [1:0] rank_stop_urg2;
    wire [NUM_RANKS-1:0] rank_hold_urg;
    wire [1:0] rank_live2;
    // A rank inside a rank-wide timing window (tRFC, tZQCS, tZQCL, tMOD, tXS, tXP) or in
    // power-down or self-refresh has no bank that allows any command. Its entries do not count
    // as available for the served-queue choice: a write drain whose writes cannot issue would
    // otherwise hold the reads of the other rank for the whole window.
    localparam integer BPR = NBANK / 2;
    generate
        if (NUM_RANKS > 1) begin : g_two_ranks
            wire [NBANK-1:0] any_ok = bank_rd_ok | bank_wr_ok | bank_act_ok | bank_pre_ok;
            assign rank_block2 = rank_block[1:0];
            assign rank_stop2  = rank_block[1:0] | rank_hold[1:0];
            assign rank_stop_urg2 = rank_block[1:0] | rank_hold_urg[1:0];
            assign rank_live2  = {|any_ok[BPR+:BPR], |any_ok[0+:BPR]};
        end else begin : g_one_rank
            wire [BPR-1:0] any_ok = bank_rd_ok[0+:BPR] | bank_wr_ok[0+:BPR] |
                bank_act_ok[0+:BPR] | bank_pre_ok[0+:BPR];
            // The absent rank is never addressed; it reads as blocked.
            assign rank_block2 = {1'b1, rank_block[0]};
            assign rank_stop2  = {1'b1, rank_block[0] | rank_hold[0]};
            assign rank_stop_urg2 = {1'b1, rank_block[0] | rank_hold_urg[0]};
            assign rank_live2  = {1'b0, |any_ok};
        end
    endgenerate

    // ------------------------------------------------------------------ fill read class
    // The write queue's flags "fill RD that a read waits on", registered at the input: they
    // come from the write buffer's line state through the write queue (a long path across
    // units) and steer only class and eligibility, never ordering or DRAM timing, so one cycle
    // of age is harmless (a flag stays set until its fill's data lands).
    reg [WRQ_DEPTH-1:0] wq_fill_rd_reg;
    always @(posedge clk) begin
        if (rst) begin
            wq_fill_rd_reg <= {WRQ_DEPTH{1'b0}};
        end else begin
            wq_fill_rd_reg <= wq_fill_rd;
        end
    end

    // ------------------------------------------------------------------ age limit prescaler
    reg  [7:0] age_div_reg;
    wire age_zero = cfg_sched_age_limit == 8'd0;
    wire age_tick = !age_zero && (age_div_reg >= (cfg_sched_age_limit - 8'd1));
    always @(posedge clk) begin
        if (rst) begin
            age_div_reg <= 8'd0;
        end else begin
            age_div_reg <= (age_tick || age_zero) ? 8'd0 : (age_div_reg + 8'd1);
        end
    end

    // ------------------------------------------------------------------ queues
    wire [RDQ_DEPTH-1:0] rq_prio_miss;
    wire [RDQ_DEPTH-1:0] rq_prio_hit;
    wire [NUM_RANKS-1:0] rq_rank_pend;
    wire [WRQ_DEPTH-1:0] wq_prio_miss;
    wire [WRQ_DEPTH-1:0] wq_prio_hit;
    wire [NUM_RANKS-1:0] wq_rank_pend;
    wire [NBANK-1:0] bs_pre_allow;
    wire [NBANK-1:0] bs_col_hold;
    /* verilator lint_off UNUSEDSIGNAL */
    // Read-queue entries are always reads and never fill RDs.
    wire [1:0] rio_rd;
    wire [NUM_RANKS-1:0] rw_rdcls;
    /* verilator lint_on UNUSEDSIGNAL */

    fl_sched_queue #(
        .N        (RDQ_DEPTH),
        .BANK_W   (BANK_W),
        .NBANK    (NBANK),
        .BG_W     (BG_W),
        .BA_W     (BA_W),
        .NUM_RANKS(NUM_RANKS),
        .IS_WQ    (0)
    ) u_rq (
        .clk             (clk),
        .rst             (rst),
        .q_valid         (rq_valid),
        .q_bank          (rq_bank),
        .q_hit           (rq_hit),
        .q_urgent        (rq_urgent),
        .q_block         ({RDQ_DEPTH{1'b0}}),
        .q_fill          ({RDQ_DEPTH{1'b0}}),
        .q_rdcls         ({RDQ_DEPTH{1'b0}}),
        .q_hiqos         (rq_hiqos),
        .q_older         (rq_older),
        .bank_open       (bank_open),
        .bank_rd_ok      (bank_rd_ok),
        .bank_wr_ok      (bank_wr_ok),
        .bank_act_ok     (bank_act_ok),
        .bank_pre_ok     (bank_pre_ok),
        .bank_ap_ok      (bank_rda_ok),
        .bs_hit_cnt      (bs_hit_cnt),
        .bs_pre_allow    (bs_pre_allow),
        .bs_col_hold     (bs_col_hold),
        .bus_col_valid   (bus_col_valid),
        .bus_col_write   (bus_col_write),
        .bus_col_ap      (bus_col_ap),
        .bus_col_fill    (bus_col_fill),
        .bus_col_bank    (bus_col_bank),
        .bus_col_here    (bus_rd_issue),
        .bus_col_idx     (bus_rd_idx),
        .bus_row_valid   (bus_row_valid),
        .bus_row_rank_cmd(bus_row_rank_cmd),
        .bus_row_bank    (bus_row_bank),
        .tb_ok           (tb_ok),
        .go              (go),
        .rank_stop       (rank_stop2),
        .rank_stop_urg   (rank_stop_urg2),
        .rank_live       (rank_live2),
        .serve           (serve_rq),
        .mode_inorder    (mode_inorder),
        .age_tick        (age_tick),
        .age_zero        (age_zero),
        .g_valid         (rg_valid),
        .g_idx           (rg_idx),
        .g_ba            (rg_ba),
        .g_aged          (rg_aged),
        .g_hiqos         (rg_hiqos),
        .g_miss          (rg_miss),
        .g_age           (rg_age),
        .io_valid        (rio_valid),
        .io_idx          (rio_idx),
        .io_bank         (rio_bank),
        .io_rd           (rio_rd),
        .io_ap           (rio_ap),
        .io_miss         (rio_miss),
        .rw_valid        (rw_valid),
        .rw_key          (rw_key),
        .rw_bank         (rw_bank),
        .rw_idx          (rw_idx),
        .rw_rdcls        (rw_rdcls),
        .rw_hiqos        (rw_hiqos),
        .e_prio_miss         (rq_prio_miss),
        .e_prio_hit          (rq_prio_hit),
        .any_avail       (rq_any_avail),
        .head_aged       (rq_head_aged),
        .rank_pend       (rq_rank_pend)
    );

    fl_sched_queue #(
        .N        (WRQ_DEPTH),
        .BANK_W   (BANK_W),
        .NBANK    (NBANK),
        .BG_W     (BG_W),
        .BA_W     (BA_W),
        .NUM_RANKS(NUM_RANKS),
        .IS_WQ    (1)
    ) u_wq (
        .clk             (clk),
        .rst             (rst),
        .q_valid         (wq_valid),
        .q_bank          (wq_bank),
        .q_hit           (wq_hit),
        .q_urgent        ({WRQ_DEPTH{1'b0}}),
        .q_block         (wq_block),
        .q_fill          (wq_fill),
        .q_rdcls         (wq_fill_rd_reg),
        .q_hiqos         (wq_hiqos),
        .q_older         (wq_older),
        .bank_open       (bank_open),
        .bank_rd_ok      (bank_rd_ok),
        .bank_wr_ok      (bank_wr_ok),
        .bank_act_ok     (bank_act_ok),
        .bank_pre_ok     (bank_pre_ok),
        .bank_ap_ok      ({NBANK{wra_ok}}),
        .bs_hit_cnt      (bs_hit_cnt),
        .bs_pre_allow    (bs_pre_allow),
        .bs_col_hold     (bs_col_hold),
        .bus_col_valid   (bus_col_valid),
        .bus_col_write   (bus_col_write),
        .bus_col_ap      (bus_col_ap),
        .bus_col_fill    (bus_col_fill),
        .bus_col_bank    (bus_col_bank),
        .bus_col_here    (bus_wr_issue),
        .bus_col_idx     (bus_wr_idx),
        .bus_row_valid   (bus_row_valid),
        .bus_row_rank_cmd(bus_row_rank_cmd),
        .bus_row_bank    (bus_row_bank),
        .tb_ok           (tb_ok),
        .go              (go),
        .rank_stop       (rank_stop2),
        .rank_stop_urg   (rank_stop2),
        .rank_live       (rank_live2),
        .serve           (serve_wq),
        .mode_inorder    (mode_inorder),
        .age_tick        (age_tick),
        .age_zero        (age_zero),
        .g_valid         (wg_valid),
        .g_idx           (wg_idx),
        .g_ba            (wg_ba),
        .g_aged          (wg_aged),
        .g_hiqos         (wg_hiqos),
        .g_miss          (wg_miss),
        .g_age           (wg_age),
        .io_valid        (wio_valid),
        .io_idx          (wio_idx),
        .io_bank         (wio_bank),
        .io_rd           (wio_rd),
        .io_ap           (wio_ap),
        .io_miss         (wio_miss),
        .rw_valid        (ww_valid),
        .rw_key          (ww_key),
        .rw_bank         (ww_bank),
        .rw_idx          (ww_idx),
        .rw_rdcls        (ww_rdcls),
        .rw_hiqos        (ww_hiqos),
        .e_prio_miss         (wq_prio_miss),
        .e_prio_hit          (wq_prio_hit),
        .any_avail       (wq_any_avail),
        .head_aged       (wq_head_aged),
        .rank_pend       (wq_rank_pend)
    );

    fl_sched_bsum #(
        .NR    (RDQ_DEPTH),
        .NW    (WRQ_DEPTH),
        .BANK_W(BANK_W),
        .NBANK (NBANK)
    ) u_bsum (
        .clk          (clk),
        .rst          (rst),
        .rq_bank      (rq_bank),
        .rq_prio_miss (rq_prio_miss),
        .rq_prio_hit  (rq_prio_hit),
        .rq_miss      (rq_valid & ~rq_hit),
        .rq_act_hit   (rq_act_hit),
        .rq_alloc_hit (rq_alloc_hit),
        .rq_alloc_bank(rq_alloc_bank),
        .wq_bank      (wq_bank),
        .wq_prio_miss (wq_prio_miss),
        .wq_prio_hit  (wq_prio_hit),
        .wq_miss      (wq_valid & ~wq_hit),
        .wq_act_hit   (wq_act_hit),
        .wq_alloc_hit (wq_alloc_hit),
        .wq_alloc_bank(wq_alloc_bank),
        .bus_col_valid(bus_col_valid),
        .bus_col_ap   (bus_col_ap),
        .bus_col_fill (bus_col_fill),
        .bus_col_bank (bus_col_bank),
        .bus_row_valid(bus_row_valid),
        .bus_row_type (bus_row_type),
        .bus_row_bank (bus_row_bank),
        .bs_hit_cnt   (bs_hit_cnt),
        .bs_pre_allow (bs_pre_allow),
        .bs_col_hold  (bs_col_hold),
        .bs_conflict  (bs_conflict)
    );

    // ------------------------------------------------------------------ stage 1: maintenance
    // An urgent read of the rank is queued: no idle-slot refresh of the rank is started.
    wire [NUM_RANKS-1:0] rq_rank_urg;
    genvar gu;
    genvar gue;
    generate
        for (gu = 0; gu < NUM_RANKS; gu = gu + 1) begin : g_rank_urg
            localparam [0:0] RANK = gu;
            wire [RDQ_DEPTH-1:0] of_rank;
            for (gue = 0; gue < RDQ_DEPTH; gue = gue + 1) begin : g_e
                assign of_rank[gue] = (NUM_RANKS == 1) || (rq_bank[gue*BANK_W+BANK_W-1] == RANK);
            end
            assign rq_rank_urg[gu] = |(rq_valid & rq_urgent & of_rank);
        end
    endgenerate


    fl_sched_maint #(
        .BANK_W   (BANK_W),
        .NBANK    (NBANK),
        .NUM_RANKS(NUM_RANKS)
    ) u_maint (
        .clk           (clk),
        .rst           (rst),
        .init_done     (init_done),
        .upd_block     (upd_block),
        .rank_block    (rank_block),
        .rank_pend     (rq_rank_pend | wq_rank_pend),
        .rank_urgent   (rq_rank_urg),
        .ref_req       (ref_req),
        .ref_force     (ref_force),
        .zq_req        (zq_req),
        .pwr_req_valid (pwr_req_valid),
        .pwr_req_type  (pwr_req_type),
        .pwr_req_rank  (pwr_req_rank),
        .init_cmd_valid(init_cmd_valid),
        .init_cmd_type (init_cmd_type),
        .init_cmd_bank (init_cmd_bank),
        .bank_open     (bank_open),
        .bank_pre_ok   (bank_pre_ok),
        .bank_pre_ph   (bank_pre_ph),
        .rank_ref_ok   (rank_ref_ok),
        .rank_mrs_ok   (rank_mrs_ok),
        .rank_zq_ok    (rank_zq_ok),
        .rank_sr_ok    (rank_sr_ok),
        .rank_pd_ok    (rank_pd_ok),
        .bus_row_valid (bus_row_valid),
        .bus_row_type  (bus_row_type),
        .bus_row_rank  (bus_row_bank[BANK_W-1]),
        .bus_pwr_ack   (bus_pwr_ack),
        .bus_init_ack  (bus_init_ack),
        .rank_hold     (rank_hold),
        .rank_hold_urgent(rank_hold_urg),
        .m_valid       (m_valid),
        .m_type        (m_type),
        .m_pwr         (m_pwr),
        .p_valid       (p_valid),
        .i_valid       (i_valid)
    );

    assign wq_rdcls = wq_fill_rd_reg;

endmodule
