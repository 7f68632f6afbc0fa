`include "fl_defs.vh"

// fl_sched: command scheduler. Picks in cycle c, issues in c+1, at most one column command
// (RD/WR of a read- or write-queue entry) and one row-slot command (ACT, PRE, PREA, REF, MRS,
// ZQCS, ZQCL, SRE, SRX, PDE, PDX) per cycle on different DFI phases, as the registered
// command bus cmd_col_* / cmd_row_* with rd_issue_* / wr_issue_* in the issue cycle.
// Policy (doc/units/sched.rst): urgent reads, then commands that need no precharge of an open
// row, then in adaptive mode the history table, then age; aged and urgent misses override
// row hits; reads before writes except between the write watermarks or with no read pending
// (a fill RD that a read waits on is served with the reads, before them);
// in-order mode issues column commands in arrival order with row commands prepared ahead.
// Structure: fl_sched_cand (stage 1: per command group the best column candidate, per rank the
// row and maintenance candidates, per-bank summaries), registered in cycle t; fl_sched_pick
// (stage 2: column and row pick with the bank flags registered at the end of t, and the command
// bus, on the bus in t+2); fl_sched_serve (served queue: write drain and turnaround). Idle
// row-hit read: queue entry visible in cycle t, command bus in t+2.
// Handshakes: pwr_req and init_cmd valid/ready, ready high in the cycle the command is on the
// bus (or, for a type that is no rank command, in the cycle it is dropped). Other inputs are
// levels or pulses without back-pressure.
module fl_sched #(
    parameter integer RDQ_DEPTH = 32,
    parameter integer WRQ_DEPTH = 32,
    parameter integer BANK_W    = 5,
    parameter integer NBANK     = 32,
    parameter integer BG_W      = 2,
    parameter integer BA_W      = 2,
    parameter integer ROW_W     = 16,
    parameter integer COL_W     = 10,
    parameter integer ROB_W     = 6,
    parameter integer TAG_W     = 7,
    parameter integer NUM_RANKS = 2
) (
    input  wire                                 clk,
    input  wire                                 rst,
    // ---------------------------------------------------------------- configuration
    input  wire [         `FL_SCHED_MODE_W-1:0] cfg_sched_mode,
    input  wire [                          7:0] cfg_wr_hi_wm,
    input  wire [                          7:0] cfg_wr_lo_wm,
    input  wire [                          7:0] cfg_sched_age_limit,
    input  wire                                 cfg_ap_en,
    input  wire [                         15:0] cfg_hist_period,
    input  wire [                          7:0] cfg_hist_hi_ratio,
    input  wire [                          7:0] cfg_hist_lo_ratio,
    // Only tCCD_S, tCCD_L and tRTRS are used here (back-to-back rules).
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 `FL_TM_W-1:0] cfg_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    // ---------------------------------------------------------------- read queue
    input  wire [                RDQ_DEPTH-1:0] rq_valid,
    input  wire [         RDQ_DEPTH*BANK_W-1:0] rq_bank,
    input  wire [          RDQ_DEPTH*ROW_W-1:0] rq_row,
    input  wire [          RDQ_DEPTH*COL_W-1:0] rq_col,
    input  wire [          RDQ_DEPTH*ROB_W-1:0] rq_tag,
    input  wire [                RDQ_DEPTH-1:0] rq_hit,
    input  wire [                RDQ_DEPTH-1:0] rq_urgent,
    input  wire [                RDQ_DEPTH-1:0] rq_hiqos,       // high QoS (SCHED.qos_en)
    input  wire [      RDQ_DEPTH*RDQ_DEPTH-1:0] rq_older,
    input  wire [                RDQ_DEPTH-1:0] rq_act_hit,     // hit set by the ACT on the bus
    input  wire                                 rq_alloc_hit,   // entry allocated with a hit
    input  wire [                   BANK_W-1:0] rq_alloc_bank,
    // ---------------------------------------------------------------- write queue
    input  wire [                WRQ_DEPTH-1:0] wq_valid,
    input  wire [         WRQ_DEPTH*BANK_W-1:0] wq_bank,
    input  wire [          WRQ_DEPTH*ROW_W-1:0] wq_row,
    input  wire [          WRQ_DEPTH*COL_W-1:0] wq_col,
    input  wire [                WRQ_DEPTH-1:0] wq_hit,
    input  wire [                WRQ_DEPTH-1:0] wq_block,
    input  wire [                WRQ_DEPTH-1:0] wq_fill,
    input  wire [                WRQ_DEPTH-1:0] wq_fill_rd,     // fill that a read waits on
    input  wire [                WRQ_DEPTH-1:0] wq_hiqos,       // high QoS (SCHED.qos_en)
    input  wire [      WRQ_DEPTH*WRQ_DEPTH-1:0] wq_older,
    input  wire [                WRQ_DEPTH-1:0] wq_act_hit,
    input  wire                                 wq_alloc_hit,
    input  wire [                   BANK_W-1:0] wq_alloc_bank,
    input  wire [          $clog2(WRQ_DEPTH):0] wrq_count,
    // ---------------------------------------------------------------- arbiter grants
    input  wire                                 a_rd_valid,
    input  wire                                 a_wr_valid,
    // ---------------------------------------------------------------- fl_bank flags
    input  wire [                    NBANK-1:0] bank_open,
    input  wire [                    NBANK-1:0] bank_rd_ok,
    input  wire [                    NBANK-1:0] bank_wr_ok,
    input  wire [                    NBANK-1:0] bank_act_ok,
    input  wire [                    NBANK-1:0] bank_pre_ok,
    input  wire [                    NBANK-1:0] bank_rda_ok,
    input  wire                                 wra_ok,
    input  wire [                  NBANK*2-1:0] bank_rd_ph,
    input  wire [                  NBANK*2-1:0] bank_wr_ph,
    input  wire [                  NBANK*2-1:0] bank_act_ph,
    input  wire [                  NBANK*2-1:0] bank_pre_ph,
    input  wire [                NUM_RANKS-1:0] rank_ref_ok,
    input  wire [                NUM_RANKS-1:0] rank_mrs_ok,
    input  wire [                NUM_RANKS-1:0] rank_zq_ok,
    input  wire [                NUM_RANKS-1:0] rank_sr_ok,
    input  wire [                NUM_RANKS-1:0] rank_pd_ok,
    // ---------------------------------------------------------------- refresh engine
    input  wire [                NUM_RANKS-1:0] ref_req,
    input  wire [                NUM_RANKS-1:0] ref_force,
    input  wire [                NUM_RANKS-1:0] zq_req,
    // ---------------------------------------------------------------- power manager
    input  wire                                 pwr_req_valid,
    input  wire [           `FL_ROW_TYPE_W-1:0] pwr_req_type,
    input  wire [                          0:0] pwr_req_rank,
    output wire                                 pwr_req_ready,
    input  wire [                NUM_RANKS-1:0] rank_block,
    input  wire                                 upd_block,
    // ---------------------------------------------------------------- init sequencer
    input  wire                                 init_cmd_valid,
    input  wire [           `FL_ROW_TYPE_W-1:0] init_cmd_type,
    input  wire [                   BANK_W-1:0] init_cmd_bank,
    input  wire [           `FL_DFI_ADDR_W-1:0] init_cmd_addr,
    output wire                                 init_cmd_ready,
    input  wire                                 init_done,
    // ---------------------------------------------------------------- issue to the queues
    output wire                                 rd_issue_valid,
    output wire [          $clog2(RDQ_DEPTH)-1:0] rd_issue_idx,
    output wire                                 wr_issue_valid,
    output wire [          $clog2(WRQ_DEPTH)-1:0] wr_issue_idx,
    output wire                                 wr_issue_fill,
    // ---------------------------------------------------------------- command bus
    output wire                                 cmd_col_valid,
    output wire                                 cmd_col_write,
    output wire                                 cmd_col_ap,
    output wire [                   BANK_W-1:0] cmd_col_bank,
    output wire [                    COL_W-1:0] cmd_col_col,
    output wire [              `FL_PHASE_W-1:0] cmd_col_phase,
    output wire [                    TAG_W-1:0] cmd_col_tag,
    output wire                                 cmd_row_valid,
    output wire [           `FL_ROW_TYPE_W-1:0] cmd_row_type,
    output wire [                   BANK_W-1:0] cmd_row_bank,
    output wire [           `FL_DFI_ADDR_W-1:0] cmd_row_addr,
    output wire [              `FL_PHASE_W-1:0] cmd_row_phase,
    // ---------------------------------------------------------------- status and events
    output wire [              `FL_TABLE_W-1:0] sched_table,
    output wire                                 sched_idle,
    output wire                                 ev_row_hit,
    output wire                                 ev_row_miss
);

    localparam integer RIW = $clog2(RDQ_DEPTH);
    localparam integer WIW = $clog2(WRQ_DEPTH);
    localparam integer PH_W = `FL_PHASE_W;
    localparam integer TYPE_W = `FL_ROW_TYPE_W;
    localparam integer ADDR_W = `FL_DFI_ADDR_W;
    localparam integer NGRP = 1 << (2 + BG_W);

    // ------------------------------------------------------------------ parameter checks
    initial begin
        if ((RDQ_DEPTH < 2) || (RDQ_DEPTH > 64) || ((1 << RIW) != RDQ_DEPTH)) begin
            $error("fl_sched: RDQ_DEPTH must be a power of two in 2..64 (%m)");
            $finish;
        end
        if ((WRQ_DEPTH < 2) || (WRQ_DEPTH > 64) || ((1 << WIW) != WRQ_DEPTH)) begin
            $error("fl_sched: WRQ_DEPTH must be a power of two in 2..64 (%m)");
            $finish;
        end
        if ((BANK_W != 1 + BG_W + BA_W) || (NBANK != (1 << BANK_W)) || (BG_W < 1)) begin
            $error("fl_sched: BANK_W must be 1 + BG_W + BA_W, NBANK 2**BANK_W, BG_W >= 1 (%m)");
            $finish;
        end
        if ((NUM_RANKS < 1) || (NUM_RANKS > 2)) begin
            $error("fl_sched: NUM_RANKS must be 1 or 2 (%m)");
            $finish;
        end
        if ((TAG_W != 1 + ((ROB_W > WIW) ? ROB_W : WIW)) || (ROB_W < 1)) begin
            $error("fl_sched: TAG_W must be 1 + max(ROB_W, log2(WRQ_DEPTH)) (%m)");
            $finish;
        end
        if ((ROW_W > ADDR_W) || (COL_W < 3)) begin
            $error("fl_sched: ROW_W must fit the DFI address, COL_W be at least 3 (%m)");
            $finish;
        end
    end

    // ------------------------------------------------------------------ mode and control
    wire mode_inorder = cfg_sched_mode == `FL_SCHED_INORDER;
    wire mode_adaptive = cfg_sched_mode == `FL_SCHED_ADAPTIVE;
    wire go = init_done && !upd_block;

    // ------------------------------------------------------------------ command bus (stage 2)
    wire                bus_col_valid;
    wire                bus_col_write;
    wire                bus_col_ap;
    wire                bus_col_fill;
    wire [BANK_W-1:0]   bus_col_bank;
    wire [COL_W-1:0]    bus_col_col;
    wire [PH_W-1:0]     bus_col_phase;
    wire [TAG_W-1:0]    bus_col_tag;
    wire                bus_rd_issue;
    wire [RIW-1:0]      bus_rd_idx;
    wire                bus_wr_issue;
    wire [WIW-1:0]      bus_wr_idx;
    wire                bus_row_valid;
    wire                bus_row_rank_cmd;
    wire [TYPE_W-1:0]   bus_row_type;
    wire [BANK_W-1:0]   bus_row_bank;
    wire [ADDR_W-1:0]   bus_row_addr;
    wire [PH_W-1:0]     bus_row_phase;
    wire                bus_init_ack;
    wire                bus_pwr_ack;
    wire                bus_ev_hit;
    wire                bus_ev_miss;
    wire [2:0]          tb_ok;

    // ------------------------------------------------------------------ candidates (stage 1)
    wire [NGRP-1:0] rg_valid;
    wire [NGRP*RIW-1:0] rg_idx;
    wire [NGRP*BA_W-1:0] rg_ba;
    wire [NGRP-1:0] rg_aged;
    wire [NGRP-1:0] rg_hiqos;
    wire [NGRP-1:0] rg_miss;
    wire [NGRP*RIW-1:0] rg_age;
    wire [1:0] rio_valid;
    wire [2*RIW-1:0] rio_idx;
    wire [2*BANK_W-1:0] rio_bank;
    wire [1:0] rio_ap;
    wire [1:0] rio_miss;
    wire [NUM_RANKS-1:0] rw_valid;
    wire [NUM_RANKS*3-1:0] rw_key;
    wire [NUM_RANKS*BANK_W-1:0] rw_bank;
    wire [NUM_RANKS*RIW-1:0] rw_idx;
    wire [NUM_RANKS-1:0] rw_hiqos;
    wire rq_any_avail;
    wire rq_head_aged;

    wire [NGRP-1:0] wg_valid;
    wire [NGRP*WIW-1:0] wg_idx;
    wire [NGRP*BA_W-1:0] wg_ba;
    wire [NGRP-1:0] wg_aged;
    wire [NGRP-1:0] wg_hiqos;
    wire [NGRP-1:0] wg_miss;
    wire [NGRP*WIW-1:0] wg_age;
    wire [1:0] wio_valid;
    wire [2*WIW-1:0] wio_idx;
    wire [2*BANK_W-1:0] wio_bank;
    wire [1:0] wio_rd;
    wire [1:0] wio_ap;
    wire [1:0] wio_miss;
    wire [NUM_RANKS-1:0] ww_valid;
    wire [NUM_RANKS*3-1:0] ww_key;
    wire [NUM_RANKS*BANK_W-1:0] ww_bank;
    wire [NUM_RANKS*WIW-1:0] ww_idx;
    wire [NUM_RANKS-1:0] ww_rdcls;
    wire [NUM_RANKS-1:0] ww_hiqos;
    wire wq_any_avail;
    wire wq_head_aged;
    wire [WRQ_DEPTH-1:0] wq_rdcls;

    wire [NBANK*2-1:0] bs_hit_cnt;
    wire [NBANK-1:0] bs_conflict;
    wire [NUM_RANKS-1:0] m_valid;
    wire [NUM_RANKS*TYPE_W-1:0] m_type;
    wire [NUM_RANKS-1:0] m_pwr;
    wire p_valid;
    wire i_valid;
    wire [1:0] rank_block2;

    // ------------------------------------------------------------------ served queue
    wire side_wr;
    wire serve_rq;
    wire serve_wq;

    fl_sched_serve #(
        .WRQ_DEPTH(WRQ_DEPTH)
    ) u_serve (
        .clk          (clk),
        .rst          (rst),
        .mode_inorder (mode_inorder),
        .mode_adaptive(mode_adaptive),
        .cfg_wr_hi_wm (cfg_wr_hi_wm),
        .cfg_wr_lo_wm (cfg_wr_lo_wm),
        .wrq_count    (wrq_count),
        .rq_any_avail (rq_any_avail),
        .wq_any_avail (wq_any_avail),
        .rq_head_aged (rq_head_aged),
        .wq_head_aged (wq_head_aged),
        .bus_rd_issue (bus_rd_issue),
        .bus_wr_issue (bus_wr_issue),
        .bus_col_fill (bus_col_fill),
        .side_wr      (side_wr),
        .serve_rq     (serve_rq),
        .serve_wq     (serve_wq)
    );

    // ------------------------------------------------------------------ stage 1
    fl_sched_cand #(
        .RDQ_DEPTH(RDQ_DEPTH),
        .WRQ_DEPTH(WRQ_DEPTH),
        .BANK_W   (BANK_W),
        .NBANK    (NBANK),
        .BG_W     (BG_W),
        .BA_W     (BA_W),
        .NUM_RANKS(NUM_RANKS)
    ) u_cand (
        .clk                (clk),
        .rst                (rst),
        .mode_inorder       (mode_inorder),
        .cfg_sched_age_limit(cfg_sched_age_limit),
        .go                 (go),
        .serve_rq           (serve_rq),
        .serve_wq           (serve_wq),
        .rq_valid           (rq_valid),
        .rq_bank            (rq_bank),
        .rq_hit             (rq_hit),
        .rq_urgent          (rq_urgent),
        .rq_hiqos           (rq_hiqos),
        .rq_older           (rq_older),
        .rq_act_hit         (rq_act_hit),
        .rq_alloc_hit       (rq_alloc_hit),
        .rq_alloc_bank      (rq_alloc_bank),
        .wq_valid           (wq_valid),
        .wq_bank            (wq_bank),
        .wq_hit             (wq_hit),
        .wq_block           (wq_block),
        .wq_fill            (wq_fill),
        .wq_fill_rd         (wq_fill_rd),
        .wq_hiqos           (wq_hiqos),
        .wq_older           (wq_older),
        .wq_act_hit         (wq_act_hit),
        .wq_alloc_hit       (wq_alloc_hit),
        .wq_alloc_bank      (wq_alloc_bank),
        .bank_open          (bank_open),
        .bank_rd_ok         (bank_rd_ok),
        .bank_wr_ok         (bank_wr_ok),
        .bank_act_ok        (bank_act_ok),
        .bank_pre_ok        (bank_pre_ok),
        .bank_rda_ok        (bank_rda_ok),
        .wra_ok             (wra_ok),
        .bank_pre_ph        (bank_pre_ph),
        .rank_ref_ok        (rank_ref_ok),
        .rank_mrs_ok        (rank_mrs_ok),
        .rank_zq_ok         (rank_zq_ok),
        .rank_sr_ok         (rank_sr_ok),
        .rank_pd_ok         (rank_pd_ok),
        .ref_req            (ref_req),
        .ref_force          (ref_force),
        .zq_req             (zq_req),
        .pwr_req_valid      (pwr_req_valid),
        .pwr_req_type       (pwr_req_type),
        .pwr_req_rank       (pwr_req_rank[0]),
        .rank_block         (rank_block),
        .upd_block          (upd_block),
        .init_cmd_valid     (init_cmd_valid),
        .init_cmd_type      (init_cmd_type),
        .init_cmd_bank      (init_cmd_bank),
        .init_done          (init_done),
        .bus_col_valid      (bus_col_valid),
        .bus_col_write      (bus_col_write),
        .bus_col_ap         (bus_col_ap),
        .bus_col_fill       (bus_col_fill),
        .bus_col_bank       (bus_col_bank),
        .bus_rd_issue       (bus_rd_issue),
        .bus_rd_idx         (bus_rd_idx),
        .bus_wr_issue       (bus_wr_issue),
        .bus_wr_idx         (bus_wr_idx),
        .bus_row_valid      (bus_row_valid),
        .bus_row_rank_cmd   (bus_row_rank_cmd),
        .bus_row_type       (bus_row_type),
        .bus_row_bank       (bus_row_bank),
        .bus_pwr_ack        (bus_pwr_ack),
        .bus_init_ack       (bus_init_ack),
        .tb_ok              (tb_ok),
        .rg_valid           (rg_valid),
        .rg_idx             (rg_idx),
        .rg_ba              (rg_ba),
        .rg_aged            (rg_aged),
        .rg_hiqos           (rg_hiqos),
        .rg_miss            (rg_miss),
        .rg_age             (rg_age),
        .rio_valid          (rio_valid),
        .rio_idx            (rio_idx),
        .rio_bank           (rio_bank),
        .rio_ap             (rio_ap),
        .rio_miss           (rio_miss),
        .rw_valid           (rw_valid),
        .rw_key             (rw_key),
        .rw_bank            (rw_bank),
        .rw_idx             (rw_idx),
        .rw_hiqos           (rw_hiqos),
        .rq_any_avail       (rq_any_avail),
        .rq_head_aged       (rq_head_aged),
        .wg_valid           (wg_valid),
        .wg_idx             (wg_idx),
        .wg_ba              (wg_ba),
        .wg_aged            (wg_aged),
        .wg_hiqos           (wg_hiqos),
        .wg_miss            (wg_miss),
        .wg_age             (wg_age),
        .wio_valid          (wio_valid),
        .wio_idx            (wio_idx),
        .wio_bank           (wio_bank),
        .wio_rd             (wio_rd),
        .wio_ap             (wio_ap),
        .wio_miss           (wio_miss),
        .ww_valid           (ww_valid),
        .ww_key             (ww_key),
        .ww_bank            (ww_bank),
        .ww_idx             (ww_idx),
        .ww_rdcls           (ww_rdcls),
        .ww_hiqos           (ww_hiqos),
        .wq_any_avail       (wq_any_avail),
        .wq_head_aged       (wq_head_aged),
        .wq_rdcls           (wq_rdcls),
        .bs_hit_cnt         (bs_hit_cnt),
        .bs_conflict        (bs_conflict),
        .m_valid            (m_valid),
        .m_type             (m_type),
        .m_pwr              (m_pwr),
        .p_valid            (p_valid),
        .i_valid            (i_valid),
        .rank_block2        (rank_block2)
    );

    // ------------------------------------------------------------------ stage 2, command bus
    fl_sched_pick #(
        .RDQ_DEPTH(RDQ_DEPTH),
        .WRQ_DEPTH(WRQ_DEPTH),
        .BANK_W   (BANK_W),
        .NBANK    (NBANK),
        .BG_W     (BG_W),
        .BA_W     (BA_W),
        .ROW_W    (ROW_W),
        .COL_W    (COL_W),
        .ROB_W    (ROB_W),
        .TAG_W    (TAG_W),
        .NUM_RANKS(NUM_RANKS)
    ) u_pick (
        .clk              (clk),
        .rst              (rst),
        .mode_inorder     (mode_inorder),
        .mode_adaptive    (mode_adaptive),
        .cfg_ap_en        (cfg_ap_en),
        .cfg_hist_period  (cfg_hist_period),
        .cfg_hist_hi_ratio(cfg_hist_hi_ratio),
        .cfg_hist_lo_ratio(cfg_hist_lo_ratio),
        .cfg_timing       (cfg_timing),
        .go               (go),
        .side_wr          (side_wr),
        .rank_block2      (rank_block2),
        .rg_valid         (rg_valid),
        .rg_idx           (rg_idx),
        .rg_ba            (rg_ba),
        .rg_aged          (rg_aged),
        .rg_hiqos         (rg_hiqos),
        .rg_miss          (rg_miss),
        .rg_age           (rg_age),
        .rio_valid        (rio_valid),
        .rio_idx          (rio_idx),
        .rio_bank         (rio_bank),
        .rio_ap           (rio_ap),
        .rio_miss         (rio_miss),
        .rw_valid         (rw_valid),
        .rw_key           (rw_key),
        .rw_bank          (rw_bank),
        .rw_idx           (rw_idx),
        .rw_hiqos         (rw_hiqos),
        .wg_valid         (wg_valid),
        .wg_idx           (wg_idx),
        .wg_ba            (wg_ba),
        .wg_aged          (wg_aged),
        .wg_hiqos         (wg_hiqos),
        .wg_miss          (wg_miss),
        .wg_age           (wg_age),
        .wio_valid        (wio_valid),
        .wio_idx          (wio_idx),
        .wio_bank         (wio_bank),
        .wio_rd           (wio_rd),
        .wio_ap           (wio_ap),
        .wio_miss         (wio_miss),
        .ww_valid         (ww_valid),
        .ww_key           (ww_key),
        .ww_bank          (ww_bank),
        .ww_idx           (ww_idx),
        .ww_rdcls         (ww_rdcls),
        .ww_hiqos         (ww_hiqos),
        .wq_rdcls         (wq_rdcls),
        .bs_hit_cnt       (bs_hit_cnt),
        .bs_conflict      (bs_conflict),
        .m_valid          (m_valid),
        .m_type           (m_type),
        .m_pwr            (m_pwr),
        .i_valid          (i_valid),
        .rq_col           (rq_col),
        .rq_tag           (rq_tag),
        .rq_row           (rq_row),
        .wq_fill          (wq_fill),
        .wq_col           (wq_col),
        .wq_row           (wq_row),
        .a_rd_valid       (a_rd_valid),
        .a_wr_valid       (a_wr_valid),
        .bank_open        (bank_open),
        .bank_rd_ok       (bank_rd_ok),
        .bank_wr_ok       (bank_wr_ok),
        .bank_act_ok      (bank_act_ok),
        .bank_pre_ok      (bank_pre_ok),
        .bank_rda_ok      (bank_rda_ok),
        .wra_ok           (wra_ok),
        .bank_rd_ph       (bank_rd_ph),
        .bank_wr_ph       (bank_wr_ph),
        .bank_act_ph      (bank_act_ph),
        .bank_pre_ph      (bank_pre_ph),
        .rank_ref_ok      (rank_ref_ok),
        .rank_mrs_ok      (rank_mrs_ok),
        .rank_zq_ok       (rank_zq_ok),
        .rank_sr_ok       (rank_sr_ok),
        .rank_pd_ok       (rank_pd_ok),
        .pwr_req_valid    (pwr_req_valid),
        .pwr_req_type     (pwr_req_type),
        .pwr_req_rank     (pwr_req_rank[0]),
        .init_cmd_type    (init_cmd_type),
        .init_cmd_bank    (init_cmd_bank),
        .init_cmd_addr    (init_cmd_addr),
        .init_done        (init_done),
        .upd_block        (upd_block),
        .bus_col_valid    (bus_col_valid),
        .bus_col_write    (bus_col_write),
        .bus_col_ap       (bus_col_ap),
        .bus_col_fill     (bus_col_fill),
        .bus_col_bank     (bus_col_bank),
        .bus_col_col      (bus_col_col),
        .bus_col_phase    (bus_col_phase),
        .bus_col_tag      (bus_col_tag),
        .bus_rd_issue     (bus_rd_issue),
        .bus_rd_idx       (bus_rd_idx),
        .bus_wr_issue     (bus_wr_issue),
        .bus_wr_idx       (bus_wr_idx),
        .bus_row_valid    (bus_row_valid),
        .bus_row_rank_cmd (bus_row_rank_cmd),
        .bus_row_type     (bus_row_type),
        .bus_row_bank     (bus_row_bank),
        .bus_row_addr     (bus_row_addr),
        .bus_row_phase    (bus_row_phase),
        .bus_init_ack     (bus_init_ack),
        .bus_pwr_ack      (bus_pwr_ack),
        .bus_ev_hit       (bus_ev_hit),
        .bus_ev_miss      (bus_ev_miss),
        .tb_ok            (tb_ok),
        .sched_table      (sched_table)
    );

    // ------------------------------------------------------------------ outputs
    assign cmd_col_valid  = bus_col_valid;
    assign cmd_col_write  = bus_col_write;
    assign cmd_col_ap     = bus_col_ap;
    assign cmd_col_bank   = bus_col_bank;
    assign cmd_col_col    = bus_col_col;
    assign cmd_col_phase  = bus_col_phase;
    assign cmd_col_tag    = bus_col_tag;
    assign cmd_row_valid  = bus_row_valid;
    assign cmd_row_type   = bus_row_type;
    assign cmd_row_bank   = bus_row_bank;
    assign cmd_row_addr   = bus_row_addr;
    assign cmd_row_phase  = bus_row_phase;
    assign rd_issue_valid = bus_rd_issue;
    assign rd_issue_idx   = bus_rd_idx;
    assign wr_issue_valid = bus_wr_issue;
    assign wr_issue_idx   = bus_wr_idx;
    assign wr_issue_fill  = bus_col_fill;
    assign init_cmd_ready = bus_init_ack;
    assign pwr_req_ready  = bus_pwr_ack;
    assign ev_row_hit     = bus_ev_hit;
    assign ev_row_miss    = bus_ev_miss;

    // Nothing pending in the scheduler: no stage-1 candidate, nothing on the bus.
    assign sched_idle = !(|rg_valid) && !(|wg_valid) && !(|rio_valid) && !(|wio_valid) &&
        !(|rw_valid) && !(|ww_valid) &&
        !(|m_valid) && !p_valid && !i_valid && !bus_col_valid && !bus_row_valid &&
        !bus_init_ack && !bus_pwr_ack;

endmodule
