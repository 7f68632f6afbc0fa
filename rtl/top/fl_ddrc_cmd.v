// fl_ddrc_cmd: command and DFI side of fl_ddrc: the scheduler, the bank machines and timing
// checker, the refresh and ZQ engine, the DFI datapath (command group, write data, read data
// and ECC) and the init and training sequencer, each on its own clock gate of core_clk.
// The gates stop while ctrl_sleep is high; each enable adds the events of running logic that
// its unit must not miss in that cycle (ctrl_sleep is a register and one cycle late).
// Latency: queue entry to column command as in fl_sched; command bus to dfi_*_pN one cycle
// (fl_dfi); read data to the ROB two cycles after the last valid phase.
// Handshakes: init_cmd and pwr_req valid/ready to the scheduler; DFI init, PHY update and
// controller update handshakes (fl_init); the command bus, issue strobes, drain, fill and
// read return to the other subsystems are strobes without back-pressure.
// DFI buses are packed over the four phases, phase n at [n*W +: W] (fl_ddrc names them per
// phase).
`include "fl_defs.vh"

module fl_ddrc_cmd #(
    parameter integer DQ_W      = 64,
    parameter integer NUM_RANKS = 2,
    parameter integer BG_W      = 2,
    parameter integer BA_W      = 2,
    parameter integer ROW_W     = 16,
    parameter integer COL_W     = 10,
    parameter integer RDQ_DEPTH = 32,
    parameter integer WB_LINES  = 32,
    parameter integer ROB_DEPTH = 64,
    // Derived: fl_ddrc passes its own values, checked below.
    parameter integer ECC_W     = (DQ_W == 64) ? 8 : 7,
    parameter integer BANK_W    = 1 + BG_W + BA_W,
    parameter integer NBANK     = 1 << BANK_W,
    parameter integer ROB_W     = $clog2(ROB_DEPTH),
    parameter integer WB_W      = $clog2(WB_LINES),
    parameter integer RDQ_W     = $clog2(RDQ_DEPTH),
    parameter integer TAG_W     = 1 + ((ROB_W > WB_W) ? ROB_W : WB_W)
) (
    // ---------------------------------------------------------------- clock, reset, power
    input  wire                          core_clk,
    input  wire                          rst,
    input  wire                          test_en,         // forces the clock gates on
    input  wire                          ctrl_sleep,      // power manager: clocks may stop
    // ---------------------------------------------------------------- configuration
    input  wire [`FL_TM_W-1:0]           cfg_timing,
    input  wire [`FL_SCHED_MODE_W-1:0]   cfg_sched_mode,
    input  wire [7:0]                    cfg_wr_hi_wm,
    input  wire [7:0]                    cfg_wr_lo_wm,
    input  wire [7:0]                    cfg_sched_age_limit,
    input  wire                          cfg_ap_en,
    input  wire [15:0]                   cfg_hist_period,
    input  wire [7:0]                    cfg_hist_hi_ratio,
    input  wire [7:0]                    cfg_hist_lo_ratio,
    input  wire                          cfg_ref_en,
    input  wire [3:0]                    cfg_ref_postpone_max,
    input  wire [`FL_FGR_W-1:0]          cfg_fgr_mode,
    input  wire                          cfg_zq_en,
    input  wire [15:0]                   cfg_zq_interval,
    input  wire [NUM_RANKS*NUM_RANKS-1:0] cfg_odt_wr_map,
    input  wire [NUM_RANKS*NUM_RANKS-1:0] cfg_odt_rd_map,
    input  wire                          cfg_ecc_en,
    input  wire                          cfg_inj_arm,
    input  wire [DQ_W-1:0]               cfg_inj_data_mask,
    input  wire [7:0]                    cfg_inj_ecc_mask,
    input  wire [511:0]                  cfg_init_seq,
    input  wire [3:0]                    cfg_init_len,
    input  wire                          cfg_init_start,
    input  wire                          cfg_train_en,
    input  wire [255:0]                  cfg_apply_seq,
    input  wire [3:0]                    cfg_apply_len,
    input  wire                          cfg_apply_done,
    input  wire [15:0]                   cfg_ctrlupd_interval,
    input  wire [15:0]                   cfg_ctrlupd_max,
    input  wire [7:0]                    cfg_ctrlupd_timeout,
    // ---------------------------------------------------------------- grants (arbiter)
    input  wire                          a_rd_valid,
    input  wire                          a_wr_valid,
    // ---------------------------------------------------------------- read queue export
    input  wire [RDQ_DEPTH-1:0]          rq_valid,
    input  wire [RDQ_DEPTH*BANK_W-1:0]   rq_bank,
    input  wire [RDQ_DEPTH*ROW_W-1:0]    rq_row,
    input  wire [RDQ_DEPTH*COL_W-1:0]    rq_col,
    input  wire [RDQ_DEPTH*ROB_W-1:0]    rq_tag,
    input  wire [RDQ_DEPTH-1:0]          rq_hit,
    input  wire [RDQ_DEPTH-1:0]          rq_urgent,
    input  wire [RDQ_DEPTH-1:0]          rq_hiqos,
    input  wire [RDQ_DEPTH*RDQ_DEPTH-1:0] rq_older,
    input  wire [RDQ_DEPTH-1:0]          rq_act_hit,
    input  wire                          rq_alloc_hit,
    input  wire [BANK_W-1:0]             rq_alloc_bank,
    // ---------------------------------------------------------------- write queue export
    input  wire [WB_LINES-1:0]           wq_valid,
    input  wire [WB_LINES*BANK_W-1:0]    wq_bank,
    input  wire [WB_LINES*ROW_W-1:0]     wq_row,
    input  wire [WB_LINES*COL_W-1:0]     wq_col,
    input  wire [WB_LINES-1:0]           wq_hit,
    input  wire [WB_LINES-1:0]           wq_block,
    input  wire [WB_LINES-1:0]           wq_fill,
    input  wire [WB_LINES-1:0]           wq_fill_rd,
    input  wire [WB_LINES-1:0]           wq_hiqos,
    input  wire [WB_LINES*WB_LINES-1:0]  wq_older,
    input  wire [WB_LINES-1:0]           wq_act_hit,
    input  wire                          wq_alloc_hit,
    input  wire [BANK_W-1:0]             wq_alloc_bank,
    input  wire [WB_W:0]                 wrq_count,
    input  wire [NUM_RANKS-1:0]          rank_pend,
    // ---------------------------------------------------------------- command bus, issue
    output wire                          cmd_col_valid,
    output wire                          cmd_col_ap,
    output wire [BANK_W-1:0]             cmd_col_bank,
    output wire                          cmd_row_valid,
    output wire [`FL_ROW_TYPE_W-1:0]     cmd_row_type,
    output wire [BANK_W-1:0]             cmd_row_bank,
    output wire [`FL_DFI_ADDR_W-1:0]     cmd_row_addr,
    output wire [NBANK-1:0]              bank_open,
    output wire [NBANK*ROW_W-1:0]        bank_row,
    output wire                          rd_issue_valid,
    output wire [RDQ_W-1:0]              rd_issue_idx,
    output wire                          wr_issue_valid,
    output wire [WB_W-1:0]               wr_issue_idx,
    output wire                          wr_issue_fill,
    // ---------------------------------------------------------------- write buffer and ROB
    output wire                          drain_req_valid,
    output wire [WB_W-1:0]               drain_req_line,
    input  wire                          drain_rsp_valid,
    input  wire [8*DQ_W-1:0]             drain_rsp_data,
    input  wire [DQ_W-1:0]               drain_rsp_strb,
    input  wire [7:0]                    drain_rsp_poison,
    output wire                          fill_valid,
    output wire [WB_W-1:0]               fill_line,
    output wire [8*DQ_W-1:0]             fill_data,
    output wire [7:0]                    fill_uerr,
    output wire                          rd_valid,
    output wire [ROB_W-1:0]              rd_rob_idx,
    output wire [8*DQ_W-1:0]             rd_data,
    output wire [7:0]                    rd_uerr,
    output wire                          rd_cerr,
    // ---------------------------------------------------------------- power manager
    input  wire                          pwr_req_valid,
    input  wire [`FL_ROW_TYPE_W-1:0]     pwr_req_type,
    input  wire                          pwr_req_rank,
    output wire                          pwr_req_ready,
    input  wire [NUM_RANKS-1:0]          rank_block,
    input  wire [NUM_RANKS-1:0]          rank_sr,
    input  wire [NUM_RANKS-1:0]          rank_sre_pend,
    input  wire                          freq_list,       // ZQCL in the applied list
    input  wire                          freq_phy_busy,
    input  wire                          freq_ref_restart,
    output wire [NUM_RANKS-1:0]          maint_due,
    output wire [NUM_RANKS-1:0]          sre_block,
    output wire                          init_list_owed,
    // ---------------------------------------------------------------- training (scrubber)
    output wire                          train_req,
    input  wire                          train_done,
    // ---------------------------------------------------------------- status and events
    output wire                          sched_idle,
    output wire                          dp_idle,
    output wire                          init_done,
    output wire                          init_ready,
    output wire                          init_mrs_busy,
    output wire                          init_seq_err,
    output wire                          init_phy_lost,
    output wire                          ctrlupd_err,
    output wire [`FL_TABLE_W-1:0]        sched_table,
    output wire [NUM_RANKS*4-1:0]        ref_pending,     // registered
    output wire                          inj_done,
    output wire                          ecc_ev_cerr,
    output wire                          ecc_ev_uerr,
    output wire [BANK_W-1:0]             ecc_ev_bank,
    output wire [ROW_W-1:0]              ecc_ev_row,
    output wire [COL_W-1:0]              ecc_ev_col,
    output wire [7:0]                    ecc_ev_syndrome,
    output wire                          ev_row_hit,
    output wire                          ev_row_miss,
    output wire                          ev_rd_data,
    output wire                          ev_wr_data,
    output wire                          ev_refresh,
    // ---------------------------------------------------------------- DFI
    output wire [`FL_PHASES*`FL_DFI_ADDR_W-1:0] dfi_address,
    output wire [`FL_PHASES*BA_W-1:0]    dfi_bank,
    output wire [`FL_PHASES*BG_W-1:0]    dfi_bg,
    output wire [`FL_PHASES-1:0]         dfi_act_n,
    output wire [`FL_PHASES*NUM_RANKS-1:0] dfi_cs_n,
    output wire [`FL_PHASES*NUM_RANKS-1:0] dfi_cke,
    output wire [`FL_PHASES*NUM_RANKS-1:0] dfi_odt,
    output wire [`FL_PHASES-1:0]         dfi_reset_n,
    output wire [`FL_PHASES-1:0]         dfi_wrdata_en,
    output wire [`FL_PHASES*2*(DQ_W+8)-1:0] dfi_wrdata,
    output wire [`FL_PHASES*2*(DQ_W+8)/8-1:0] dfi_wrdata_mask,
    output wire [`FL_PHASES-1:0]         dfi_rddata_en,
    input  wire [`FL_PHASES*2*(DQ_W+8)-1:0] dfi_rddata,
    input  wire [`FL_PHASES-1:0]         dfi_rddata_valid,
    output wire                          init_dfi_start,  // ORed with the frequency change's
    input  wire                          dfi_init_complete,
    output wire                          dfi_ctrlupd_req,
    input  wire                          dfi_ctrlupd_ack,
    input  wire                          dfi_phyupd_req,
    input  wire [1:0]                    dfi_phyupd_type,
    output wire                          dfi_phyupd_ack
);

    // ------------------------------------------------------------------ parameter checks
    initial begin
        if ((DQ_W != 64 && DQ_W != 32) || ECC_W != ((DQ_W == 64) ? 8 : 7)) begin
            $error("fl_ddrc_cmd: DQ_W must be 64 or 32, ECC_W its check width (%m)");
            $finish;
        end
        if (BANK_W != 1 + BG_W + BA_W || NBANK != (1 << BANK_W) ||
            TAG_W != 1 + ((ROB_W > WB_W) ? ROB_W : WB_W)) begin
            $error("fl_ddrc_cmd: BANK_W, NBANK or TAG_W inconsistent with the geometry (%m)");
            $finish;
        end
        if ((1 << ROB_W) != ROB_DEPTH || (1 << WB_W) != WB_LINES || (1 << RDQ_W) != RDQ_DEPTH) begin
            $error("fl_ddrc_cmd: ROB_W, WB_W, RDQ_W must be log2 of the depths (%m)");
            $finish;
        end
    end

    // ------------------------------------------------------------------ internal buses
    // Command bus fields that stay on this side.
    wire                          cmd_col_write;
    wire [COL_W-1:0]              cmd_col_col;
    wire [`FL_PHASE_W-1:0]        cmd_col_phase;
    wire [TAG_W-1:0]              cmd_col_tag;
    wire [`FL_PHASE_W-1:0]        cmd_row_phase;

    // Bank state and timing readiness.
    wire [NBANK-1:0]              bank_rd_ok;
    wire [NBANK-1:0]              bank_wr_ok;
    wire [NBANK-1:0]              bank_act_ok;
    wire [NBANK-1:0]              bank_pre_ok;
    wire [NBANK-1:0]              bank_rda_ok;
    wire                          wra_ok;
    wire [NBANK*2-1:0]            bank_rd_ph;
    wire [NBANK*2-1:0]            bank_wr_ph;
    wire [NBANK*2-1:0]            bank_act_ph;
    wire [NBANK*2-1:0]            bank_pre_ph;
    wire [NUM_RANKS-1:0]          rank_ref_ok;
    wire [NUM_RANKS-1:0]          rank_mrs_ok;
    wire [NUM_RANKS-1:0]          rank_zq_ok;
    wire [NUM_RANKS-1:0]          rank_sr_ok;
    wire [NUM_RANKS-1:0]          rank_pd_ok;

    // Maintenance and the sequencer's commands.
    wire [NUM_RANKS-1:0]          ref_req;
    wire [NUM_RANKS-1:0]          ref_force;
    wire [NUM_RANKS-1:0]          zq_req;
    wire                          init_cmd_valid;
    wire [`FL_ROW_TYPE_W-1:0]     init_cmd_type;
    wire [BANK_W-1:0]             init_cmd_bank;
    wire [`FL_DFI_ADDR_W-1:0]     init_cmd_addr;
    wire                          init_cmd_ready;
    // Post-apply mode-register list running: the scheduler issues only the sequencer's
    // commands, as before init_done.
    wire                          sched_run = init_done && !init_mrs_busy;
    wire                          init_reset_n;
    wire [NUM_RANKS-1:0]          init_cke;
    wire                          upd_block;
    // Postponed refreshes per rank, a status field only (register file): registered at the
    // boundary, one refresh clock later than the refresh engine's count.
    wire [NUM_RANKS*4-1:0]        ref_pending_c;
    reg  [NUM_RANKS*4-1:0]        ref_pending_reg;

    // ------------------------------------------------------------------ clock gates
    wire                          sched_clk;
    wire                          bank_clk;
    wire                          refresh_clk;
    wire                          dfi_clk;
    wire                          init_clk;

    // Units that stop while ctrl_sleep is high (every rank in self-refresh, nothing queued or
    // in flight, in a controller quiesce or not). ctrl_sleep is a register and one cycle late,
    // so each enable adds, in their own cycle, the events from running logic that the unit
    // must not miss: arbiter grants (the scheduler's read/write mix counters), the register
    // file's pulses (ECC error injection, sequence start, timing set applied in self-refresh)
    // and the PHY's requests and the acknowledges of open handshakes (init). The synchronous
    // reset always runs the clocks.
    wire ctrl_run = rst || !ctrl_sleep;

    fl_clk_gate u_sched_cg (
        .clk_in  (core_clk),
        .en      (ctrl_run || a_rd_valid || a_wr_valid),
        .test_en (test_en),
        .clk_out (sched_clk)
    );

    fl_clk_gate u_bank_cg (
        .clk_in  (core_clk),
        .en      (ctrl_run),
        .test_en (test_en),
        .clk_out (bank_clk)
    );

    fl_clk_gate u_refresh_cg (
        .clk_in  (core_clk),
        .en      (ctrl_run),
        .test_en (test_en),
        .clk_out (refresh_clk)
    );

    fl_clk_gate u_dfi_cg (
        .clk_in  (core_clk),
        .en      (ctrl_run || cfg_inj_arm),
        .test_en (test_en),
        .clk_out (dfi_clk)
    );

    // Init also runs while the PHY's init-complete is low (a lost PHY is flagged at once) and
    // while a PHY or controller update handshake is open, so that it answers and closes it.
    fl_clk_gate u_init_cg (
        .clk_in  (core_clk),
        .en      (ctrl_run || cfg_apply_done || cfg_init_start || !dfi_init_complete ||
                  dfi_phyupd_req || dfi_phyupd_ack || dfi_ctrlupd_req || dfi_ctrlupd_ack),
        .test_en (test_en),
        .clk_out (init_clk)
    );

    // ------------------------------------------------------------------ scheduler
    fl_sched #(
        .RDQ_DEPTH      (RDQ_DEPTH),
        .WRQ_DEPTH      (WB_LINES),
        .BANK_W         (BANK_W),
        .NBANK          (NBANK),
        .BG_W           (BG_W),
        .BA_W           (BA_W),
        .ROW_W          (ROW_W),
        .COL_W          (COL_W),
        .ROB_W          (ROB_W),
        .TAG_W          (TAG_W),
        .NUM_RANKS      (NUM_RANKS)
    ) u_sched (
        .clk            (sched_clk),
        .rst            (rst),
        .cfg_sched_mode (cfg_sched_mode),
        .cfg_wr_hi_wm   (cfg_wr_hi_wm),
        .cfg_wr_lo_wm   (cfg_wr_lo_wm),
        .cfg_sched_age_limit(cfg_sched_age_limit),
        .cfg_ap_en      (cfg_ap_en),
        .cfg_hist_period(cfg_hist_period),
        .cfg_hist_hi_ratio(cfg_hist_hi_ratio),
        .cfg_hist_lo_ratio(cfg_hist_lo_ratio),
        .cfg_timing     (cfg_timing),
        .rq_valid       (rq_valid),
        .rq_bank        (rq_bank),
        .rq_row         (rq_row),
        .rq_col         (rq_col),
        .rq_tag         (rq_tag),
        .rq_hit         (rq_hit),
        .rq_urgent      (rq_urgent),
        .rq_hiqos       (rq_hiqos),
        .rq_older       (rq_older),
        .rq_act_hit     (rq_act_hit),
        .rq_alloc_hit   (rq_alloc_hit),
        .rq_alloc_bank  (rq_alloc_bank),
        .wq_valid       (wq_valid),
        .wq_bank        (wq_bank),
        .wq_row         (wq_row),
        .wq_col         (wq_col),
        .wq_hit         (wq_hit),
        .wq_block       (wq_block),
        .wq_fill        (wq_fill),
        .wq_fill_rd     (wq_fill_rd),
        .wq_hiqos       (wq_hiqos),
        .wq_older       (wq_older),
        .wq_act_hit     (wq_act_hit),
        .wq_alloc_hit   (wq_alloc_hit),
        .wq_alloc_bank  (wq_alloc_bank),
        .wrq_count      (wrq_count),
        .a_rd_valid     (a_rd_valid),
        .a_wr_valid     (a_wr_valid),
        .bank_open      (bank_open),
        .bank_rd_ok     (bank_rd_ok),
        .bank_wr_ok     (bank_wr_ok),
        .bank_act_ok    (bank_act_ok),
        .bank_pre_ok    (bank_pre_ok),
        .bank_rda_ok    (bank_rda_ok),
        .wra_ok         (wra_ok),
        .bank_rd_ph     (bank_rd_ph),
        .bank_wr_ph     (bank_wr_ph),
        .bank_act_ph    (bank_act_ph),
        .bank_pre_ph    (bank_pre_ph),
        .rank_ref_ok    (rank_ref_ok),
        .rank_mrs_ok    (rank_mrs_ok),
        .rank_zq_ok     (rank_zq_ok),
        .rank_sr_ok     (rank_sr_ok),
        .rank_pd_ok     (rank_pd_ok),
        .ref_req        (ref_req),
        .ref_force      (ref_force),
        .zq_req         (zq_req),
        .pwr_req_valid  (pwr_req_valid),
        .pwr_req_type   (pwr_req_type),
        .pwr_req_rank   (pwr_req_rank),
        .pwr_req_ready  (pwr_req_ready),
        .rank_block     (rank_block),
        .upd_block      (upd_block),
        .init_cmd_valid (init_cmd_valid),
        .init_cmd_type  (init_cmd_type),
        .init_cmd_bank  (init_cmd_bank),
        .init_cmd_addr  (init_cmd_addr),
        .init_cmd_ready (init_cmd_ready),
        .init_done      (sched_run),
        .rd_issue_valid (rd_issue_valid),
        .rd_issue_idx   (rd_issue_idx),
        .wr_issue_valid (wr_issue_valid),
        .wr_issue_idx   (wr_issue_idx),
        .wr_issue_fill  (wr_issue_fill),
        .cmd_col_valid  (cmd_col_valid),
        .cmd_col_write  (cmd_col_write),
        .cmd_col_ap     (cmd_col_ap),
        .cmd_col_bank   (cmd_col_bank),
        .cmd_col_col    (cmd_col_col),
        .cmd_col_phase  (cmd_col_phase),
        .cmd_col_tag    (cmd_col_tag),
        .cmd_row_valid  (cmd_row_valid),
        .cmd_row_type   (cmd_row_type),
        .cmd_row_bank   (cmd_row_bank),
        .cmd_row_addr   (cmd_row_addr),
        .cmd_row_phase  (cmd_row_phase),
        .sched_table    (sched_table),
        .sched_idle     (sched_idle),
        .ev_row_hit     (ev_row_hit),
        .ev_row_miss    (ev_row_miss)
    );

    // ------------------------------------------------------------------ bank machines, timing
    fl_bank #(
        .NBANK          (NBANK),
        .BANK_W         (BANK_W),
        .NUM_RANKS      (NUM_RANKS),
        .BG_W           (BG_W),
        .BA_W           (BA_W),
        .ROW_W          (ROW_W)
    ) u_bank (
        .clk            (bank_clk),
        .rst            (rst),
        .cfg_timing     (cfg_timing),
        .cfg_fgr_mode   (cfg_fgr_mode),
        .cmd_col_valid  (cmd_col_valid),
        .cmd_col_write  (cmd_col_write),
        .cmd_col_ap     (cmd_col_ap),
        .cmd_col_bank   (cmd_col_bank),
        .cmd_col_phase  (cmd_col_phase),
        .cmd_row_valid  (cmd_row_valid),
        .cmd_row_type   (cmd_row_type),
        .cmd_row_bank   (cmd_row_bank),
        .cmd_row_addr   (cmd_row_addr),
        .cmd_row_phase  (cmd_row_phase),
        .bank_open      (bank_open),
        .bank_row       (bank_row),
        .bank_rd_ok     (bank_rd_ok),
        .bank_wr_ok     (bank_wr_ok),
        .bank_act_ok    (bank_act_ok),
        .bank_pre_ok    (bank_pre_ok),
        .bank_rda_ok    (bank_rda_ok),
        .wra_ok         (wra_ok),
        .bank_rd_ph     (bank_rd_ph),
        .bank_wr_ph     (bank_wr_ph),
        .bank_act_ph    (bank_act_ph),
        .bank_pre_ph    (bank_pre_ph),
        .rank_ref_ok    (rank_ref_ok),
        .rank_mrs_ok    (rank_mrs_ok),
        .rank_zq_ok     (rank_zq_ok),
        .rank_sr_ok     (rank_sr_ok),
        .rank_pd_ok     (rank_pd_ok)
    );

    // ------------------------------------------------------------------ refresh and ZQ
    fl_refresh #(
        .NUM_RANKS(NUM_RANKS),
        .RDQ_DEPTH(RDQ_DEPTH),
        .WRQ_DEPTH(WB_LINES),
        .BANK_W   (BANK_W)
    ) u_refresh (
        .clk            (refresh_clk),
        .rst            (rst),
        .cfg_timing     (cfg_timing),
        .cfg_ref_en     (cfg_ref_en),
        .cfg_ref_postpone_max(cfg_ref_postpone_max),
        .cfg_fgr_mode   (cfg_fgr_mode),
        .cfg_zq_en      (cfg_zq_en),
        .cfg_zq_interval(cfg_zq_interval),
        .init_done      (init_done),
        .rank_sr        (rank_sr),
        .rank_pend      (rank_pend),
        .timer_restart  (freq_ref_restart),
        .rank_sre_pend  (rank_sre_pend),
        .rq_hit         (rq_hit),
        .rq_bank        (rq_bank),
        .wq_hit         (wq_hit),
        .wq_bank        (wq_bank),
        .cmd_row_valid  (cmd_row_valid),
        .cmd_row_type   (cmd_row_type),
        .cmd_row_rank   (cmd_row_bank[BANK_W-1]),
        .ref_req        (ref_req),
        .ref_force      (ref_force),
        .zq_req         (zq_req),
        .maint_due      (maint_due),
        .sre_block      (sre_block),
        .ref_pending    (ref_pending_c),
        .ev_refresh     (ev_refresh)
    );

    always @(posedge refresh_clk) begin
        if (rst) begin
            ref_pending_reg <= {NUM_RANKS * 4{1'b0}};
        end else begin
            ref_pending_reg <= ref_pending_c;
        end
    end

    assign ref_pending = ref_pending_reg;

    // ------------------------------------------------------------------ DFI datapath
    fl_dfi #(
        .DQ_W           (DQ_W),
        .ECC_W          (ECC_W),
        .NUM_RANKS      (NUM_RANKS),
        .BANK_W         (BANK_W),
        .BG_W           (BG_W),
        .BA_W           (BA_W),
        .ROW_W          (ROW_W),
        .COL_W          (COL_W),
        .ROB_W          (ROB_W),
        .WB_W           (WB_W),
        .TAG_W          (TAG_W),
        .ROB_DEPTH      (ROB_DEPTH)
    ) u_dfi (
        .clk            (dfi_clk),
        .rst            (rst),
        .cfg_timing     (cfg_timing),
        .cfg_odt_wr_map (cfg_odt_wr_map),
        .cfg_odt_rd_map (cfg_odt_rd_map),
        .cfg_ecc_en     (cfg_ecc_en),
        .cfg_inj_arm    (cfg_inj_arm),
        .cfg_inj_data_mask(cfg_inj_data_mask),
        .cfg_inj_ecc_mask(cfg_inj_ecc_mask),
        .inj_done       (inj_done),
        .init_done      (init_done),
        .init_reset_n   (init_reset_n),
        .init_cke       (init_cke),
        .cmd_col_valid  (cmd_col_valid),
        .cmd_col_write  (cmd_col_write),
        .cmd_col_ap     (cmd_col_ap),
        .cmd_col_bank   (cmd_col_bank),
        .cmd_col_col    (cmd_col_col),
        .cmd_col_phase  (cmd_col_phase),
        .cmd_col_tag    (cmd_col_tag),
        .cmd_row_valid  (cmd_row_valid),
        .cmd_row_type   (cmd_row_type),
        .cmd_row_bank   (cmd_row_bank),
        .cmd_row_addr   (cmd_row_addr),
        .cmd_row_phase  (cmd_row_phase),
        .drain_req_valid(drain_req_valid),
        .drain_req_line (drain_req_line),
        .drain_rsp_valid(drain_rsp_valid),
        .drain_rsp_data (drain_rsp_data),
        .drain_rsp_strb (drain_rsp_strb),
        .drain_rsp_poison(drain_rsp_poison),
        .fill_valid     (fill_valid),
        .fill_line      (fill_line),
        .fill_data      (fill_data),
        .fill_uerr      (fill_uerr),
        .rd_valid       (rd_valid),
        .rd_rob_idx     (rd_rob_idx),
        .rd_data        (rd_data),
        .rd_uerr        (rd_uerr),
        .rd_cerr        (rd_cerr),
        .ecc_ev_cerr    (ecc_ev_cerr),
        .ecc_ev_uerr    (ecc_ev_uerr),
        .ecc_ev_bank    (ecc_ev_bank),
        .ecc_ev_row     (ecc_ev_row),
        .ecc_ev_col     (ecc_ev_col),
        .ecc_ev_syndrome(ecc_ev_syndrome),
        .ev_rd_data     (ev_rd_data),
        .ev_wr_data     (ev_wr_data),
        .dp_idle        (dp_idle),
        .dfi_address    (dfi_address),
        .dfi_bank       (dfi_bank),
        .dfi_bg         (dfi_bg),
        .dfi_act_n      (dfi_act_n),
        .dfi_cs_n       (dfi_cs_n),
        .dfi_cke        (dfi_cke),
        .dfi_odt        (dfi_odt),
        .dfi_reset_n    (dfi_reset_n),
        .dfi_wrdata_en  (dfi_wrdata_en),
        .dfi_wrdata     (dfi_wrdata),
        .dfi_wrdata_mask(dfi_wrdata_mask),
        .dfi_rddata_en  (dfi_rddata_en),
        .dfi_rddata     (dfi_rddata),
        .dfi_rddata_valid(dfi_rddata_valid)
    );


    // ------------------------------------------------------------------ init and training
    fl_init #(
        .NUM_RANKS      (NUM_RANKS),
        .BANK_W         (BANK_W)
    ) u_init (
        .clk            (init_clk),
        .rst            (rst),
        .cfg_timing     (cfg_timing),
        .cfg_init_seq   (cfg_init_seq),
        .cfg_init_len   (cfg_init_len),
        .cfg_init_start (cfg_init_start),
        .cfg_train_en   (cfg_train_en),
        .cfg_apply_seq  (cfg_apply_seq),
        .cfg_apply_len  (cfg_apply_len),
        .apply_done     (cfg_apply_done),
        .apply_zqcl     (freq_list),
        .freq_phy       (freq_phy_busy),
        .apply_owed     (init_list_owed),
        .rank_sr        (rank_sr),
        .cfg_ctrlupd_interval(cfg_ctrlupd_interval),
        .cfg_ctrlupd_max(cfg_ctrlupd_max),
        .cfg_ctrlupd_timeout(cfg_ctrlupd_timeout),
        .init_cmd_valid (init_cmd_valid),
        .init_cmd_type  (init_cmd_type),
        .init_cmd_bank  (init_cmd_bank),
        .init_cmd_addr  (init_cmd_addr),
        .init_cmd_ready (init_cmd_ready),
        .init_done      (init_done),
        .init_ready     (init_ready),
        .init_mrs_busy  (init_mrs_busy),
        .init_seq_err   (init_seq_err),
        .init_phy_lost  (init_phy_lost),
        .ctrlupd_err    (ctrlupd_err),
        .init_reset_n   (init_reset_n),
        .init_cke       (init_cke),
        .train_req      (train_req),
        .train_done     (train_done),
        .sched_idle     (sched_idle),
        .dp_idle        (dp_idle),
        .upd_block      (upd_block),
        .dfi_init_start (init_dfi_start),
        .dfi_init_complete(dfi_init_complete),
        .dfi_ctrlupd_req(dfi_ctrlupd_req),
        .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
        .dfi_phyupd_req (dfi_phyupd_req),
        .dfi_phyupd_type(dfi_phyupd_type),
        .dfi_phyupd_ack (dfi_phyupd_ack)
    );


endmodule
