// fl_refresh: per-rank all-bank refresh and ZQ calibration requests (doc/units/refresh.rst).
// Per rank a tREFI interval timer in DRAM clocks (four per cycle, remainder kept) runs while
// initialization is done and refresh is enabled, holds in self-refresh, starts when init_done
// or CTRL.ref_en rises (rank 1 half an interval ahead), again at timer_restart (owed counts
// kept). Each expiry adds one owed refresh, each REF removes one except the extra ones after an
// exit (a REF at the limit always pays). ref_force: owed count at the limit P << mode (P =
// REF.postpone_max, above 8 taken as 8; with P = 0 one owed from each interval start). ref_req:
// forced; owed in an idle slot (nothing of the rank queued, or from half the limit no queued
// row hit of the rank and an ACT of it since its last REF), no SRE of it requested; extra ones
// open, no hit of the rank queued and nothing of it queued or an ACT of it (or the exit) since
// its last REF; or a group open (2x, 4x: REFs since the last mode change not a multiple of
// 1 << mode, JESD79-4 "Changing Refresh Rate") and nothing of the rank queued. maint_due (to
// fl_power, no power-down): a refresh owed, extra or of an open group, or a ZQCS owed.
// sre_block (no self-refresh entry): the extra ones, an open group, a ZQCS, a refresh at the
// limit, or one below it with an expiry within five cycles. ZQ: a ZQCS after REF.zq_interval
// refreshes (0 or 1: every one) and after every exit, while CTRL.zq_en (after an exit once
// nothing of the rank is queued). Mode: interval tREFI >> mode, 1 << mode extra REFs after an
// exit, owed counts converted at a change.
// Latency: outputs registered; a REF in t lowers ref_req and maint_due, and raises ev_refresh,
// in t+1; a queued row hit (or, no ACT since the REF, any entry) lowers an unforced ref_req.
`include "fl_defs.vh"
module fl_refresh #(
    parameter integer NUM_RANKS = 2,
    parameter integer RDQ_DEPTH = 32,
    parameter integer WRQ_DEPTH = 32,
    parameter integer BANK_W    = 5
) (
    input  wire                      clk,
    input  wire                      rst,
    // ---------------------------------------------------------------- configuration
    // Only tREFI is used from the timing set.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        `FL_TM_W-1:0] cfg_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      cfg_ref_en,
    input  wire [               3:0] cfg_ref_postpone_max,
    input  wire [     `FL_FGR_W-1:0] cfg_fgr_mode,  // active fine-granularity mode
    input  wire                      cfg_zq_en,
    input  wire [              15:0] cfg_zq_interval,
    // ---------------------------------------------------------------- state
    input  wire                      init_done,
    input  wire [     NUM_RANKS-1:0] rank_sr,
    input  wire [     NUM_RANKS-1:0] rank_pend,     // some entry of the rank is queued
    input  wire                      timer_restart, // pulse: interval timers start again
    input  wire [     NUM_RANKS-1:0] rank_sre_pend, // SRE of the rank requested (fl_power)
    // ---------------------------------------------------------------- queues (row hits)
    input  wire [         RDQ_DEPTH-1:0] rq_hit,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the rank bit (bank bit BANK_W-1) of each entry's bank is used.
    input  wire [  RDQ_DEPTH*BANK_W-1:0] rq_bank,
    input  wire [         WRQ_DEPTH-1:0] wq_hit,
    input  wire [  WRQ_DEPTH*BANK_W-1:0] wq_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    // ---------------------------------------------------------------- command bus (row slot)
    input  wire                      cmd_row_valid,
    input  wire [`FL_ROW_TYPE_W-1:0] cmd_row_type,
    input  wire                      cmd_row_rank,
    // ---------------------------------------------------------------- requests and status
    output wire [     NUM_RANKS-1:0] ref_req,
    output wire [     NUM_RANKS-1:0] ref_force,
    output wire [     NUM_RANKS-1:0] zq_req,
    output wire [     NUM_RANKS-1:0] maint_due,
    output wire [     NUM_RANKS-1:0] sre_block,
    output wire [   NUM_RANKS*4-1:0] ref_pending,
    output wire                      ev_refresh
);

    localparam integer FW = `FL_TM_FW;
    localparam integer ACC_W = FW + 1;
    // Owed count in REF commands of the active mode: up to 8 << 2 = 32 at the limit.
    localparam integer PEND_W = 6;
    localparam [PEND_W-1:0] PEND_MAX = 6'd63;
    localparam [PEND_W-1:0] PEND_ONE = 6'd1;
    localparam [PEND_W-1:0] STATUS_MAX = 6'd15;
    localparam [3:0] POSTPONE_LIMIT = 4'd8;
    // Extra REF after a self-refresh exit: 1 << mode (one REF1x, two REF2x, four REF4x).
    localparam integer EXTRA_W = 3;
    localparam [EXTRA_W-1:0] EXTRA_ONE = 3'd1;
    // Owed count converted at a mode change through REF4x units (two bits more).
    localparam integer CONV_W = PEND_W + 2;
    // REF commands since the last mode change modulo 1 << mode, and REFs issued ahead of their
    // interval to complete such a group (at most three REF4x).
    localparam integer GRP_W = 2;
    localparam [GRP_W-1:0] GRP_ONE = 2'd1;
    localparam [FW-1:0] REFI_MIN = 16'd4;
    localparam [ACC_W-1:0] ACC_STEP = 17'd4;
    // An expiry in this cycle or the next four: acc_reg + 5 x ACC_STEP reaches the interval.
    localparam [ACC_W-1:0] ACC_AHEAD = 17'd20;
    localparam [ACC_W-1:0] ZQ_ONE = 17'd1;

    initial begin
        if ((NUM_RANKS < 1) || (NUM_RANKS > 2) || (RDQ_DEPTH < 1) || (WRQ_DEPTH < 1) ||
            (BANK_W < 2)) begin
            $error("fl_refresh: NUM_RANKS 1 or 2, queue depths at least 1, BANK_W >= 2 (%m)");
            $finish;
        end
    end

    // ------------------------------------------------------------------ configuration
    // The interval, tREFI >> mode, is at least one core cycle: at most one expiry per cycle.
    // Registered once; the timing set and the mode change only with every rank in
    // self-refresh or before initialization.
    wire [FW-1:0] t_refi = cfg_timing[`FL_TM(`FL_T_REFI)];
    wire [FW-1:0] t_refi_x = t_refi >> cfg_fgr_mode;
    wire [PEND_W-1:0] postpone_p = (cfg_ref_postpone_max > POSTPONE_LIMIT) ?
        {2'b00, POSTPONE_LIMIT} : {2'b00, cfg_ref_postpone_max};
    reg  [FW-1:0] refi_reg;
    reg  [PEND_W-1:0] force_at_reg;
    reg  [PEND_W-1:0] force_at_m1_reg;  // force_at_reg - 1 (force_at_reg is at least 1)
    reg  [PEND_W-1:0] slot_at_reg;
    reg  [PEND_W-1:0] start_pend_reg;
    reg  [EXTRA_W-1:0] extra_num_reg;
    reg  [GRP_W-1:0] grp_mask_reg;
    reg  [`FL_FGR_W-1:0] mode_reg;

    always @(posedge clk) begin
        refi_reg <= (t_refi_x < REFI_MIN) ? REFI_MIN : t_refi_x;
    end

    // Forced from P << mode pending refreshes on (P limited to 8); with P = 0 from the first.
    // A rank with work queued takes an unforced REF from half of that on (at least one owed):
    // below it the postponement margin keeps REFs out of bursts of traffic
    // (doc/units/refresh.rst, "Placement").
    wire [PEND_W-1:0] force_at_c = postpone_p << cfg_fgr_mode;
    wire [PEND_W-1:0] slot_at_c = force_at_c >> 1;
    always @(posedge clk) begin
        if (cfg_ref_postpone_max == 4'd0) begin
            force_at_reg    <= PEND_ONE;
            force_at_m1_reg <= {PEND_W{1'b0}};
        end else begin
            force_at_reg    <= force_at_c;
            force_at_m1_reg <= force_at_c - PEND_ONE;
        end
        slot_at_reg <= (slot_at_c == {PEND_W{1'b0}}) ? PEND_ONE : slot_at_c;
        start_pend_reg <= (cfg_ref_postpone_max == 4'd0) ? PEND_ONE : {PEND_W{1'b0}};
        extra_num_reg  <= EXTRA_ONE << cfg_fgr_mode;
        grp_mask_reg   <= (GRP_ONE << cfg_fgr_mode) - GRP_ONE;
    end

    // Mode of the cycle before: a difference is a mode change (at an apply, every rank in
    // self-refresh), at which the owed counts are converted.
    always @(posedge clk) begin
        if (rst) begin
            mode_reg <= `FL_FGR_1X;
        end else begin
            mode_reg <= cfg_fgr_mode;
        end
    end

    wire mode_change = (mode_reg != cfg_fgr_mode);
    // Shifts into and out of REF4x units (the modes are 0 .. 2; the reserved 3 never comes).
    wire [1:0] sh_old = 2'd2 - mode_reg;
    wire [1:0] sh_new = 2'd2 - cfg_fgr_mode;
    wire [CONV_W-1:0] conv_round = ({{(CONV_W - 1) {1'b0}}, 1'b1} << sh_new) -
        {{(CONV_W - 1) {1'b0}}, 1'b1};

    // ------------------------------------------------------------------ command decode
    wire bus_ref = cmd_row_valid && (cmd_row_type == `FL_ROW_REF);
    wire bus_act = cmd_row_valid && (cmd_row_type == `FL_ROW_ACT);
    wire bus_zq = cmd_row_valid &&
        ((cmd_row_type == `FL_ROW_ZQCS) || (cmd_row_type == `FL_ROW_ZQCL));

    reg ev_refresh_reg;

    always @(posedge clk) begin
        if (rst) begin
            ev_refresh_reg <= 1'b0;
        end else begin
            ev_refresh_reg <= bus_ref;
        end
    end

    assign ev_refresh = ev_refresh_reg;

    // ------------------------------------------------------------------ per rank
    genvar gr;
    genvar ge;
    generate
        for (gr = 0; gr < NUM_RANKS; gr = gr + 1) begin : g_rank
            localparam integer RANK_IDX = gr;
            wire ref_hit = bus_ref && (cmd_row_rank == RANK_IDX[0]);
            wire zq_hit = bus_zq && (cmd_row_rank == RANK_IDX[0]);
            wire act_hit = bus_act && (cmd_row_rank == RANK_IDX[0]);
            wire run_c = init_done && cfg_ref_en;
            wire in_sr = rank_sr[gr];
            // Stagger: rank 1 starts half an interval in.
            wire [ACC_W-1:0] acc_start = (RANK_IDX == 1) ?
                {2'b00, refi_reg[FW-1:1]} : {ACC_W{1'b0}};

            // Row hits of the rank in either queue (one rank: every entry is of rank 0).
            wire [RDQ_DEPTH-1:0] rq_of_rank;
            wire [WRQ_DEPTH-1:0] wq_of_rank;
            for (ge = 0; ge < RDQ_DEPTH; ge = ge + 1) begin : g_rq
                assign rq_of_rank[ge] = (NUM_RANKS == 1) ||
                    (rq_bank[ge*BANK_W+BANK_W-1] == RANK_IDX[0]);
            end
            for (ge = 0; ge < WRQ_DEPTH; ge = ge + 1) begin : g_wq
                assign wq_of_rank[ge] = (NUM_RANKS == 1) ||
                    (wq_bank[ge*BANK_W+BANK_W-1] == RANK_IDX[0]);
            end
            wire hit_pend = (|(rq_hit & rq_of_rank)) || (|(wq_hit & wq_of_rank));

            reg run_reg;
            reg sr_reg;
            reg [ACC_W-1:0] acc_reg;
            reg [ACC_W-1:0] acc_next;
            reg expire;
            reg [PEND_W-1:0] pend_reg;
            reg [PEND_W-1:0] pend_next;
            reg [EXTRA_W-1:0] extra_reg;
            reg [EXTRA_W-1:0] extra_next;
            reg [GRP_W-1:0] grp_reg;
            reg [GRP_W-1:0] grp_next;
            reg [GRP_W-1:0] ahead_reg;
            reg [GRP_W-1:0] ahead_next;
            reg force_reg;
            reg req_reg;
            reg due_reg;
            reg sre_block_reg;
            reg [FW-1:0] zq_cnt_reg;
            reg [FW-1:0] zq_cnt_next;
            reg zq_req_reg;
            reg zq_req_next;
            reg zq_owed_reg;
            reg zq_owed_next;
            reg zq_exit_reg;
            reg zq_exit_next;
            reg act_seen_reg;
            reg act_seen_next;

            wire start = run_c && !run_reg;
            wire sr_exit = sr_reg && !in_sr;
            // The first REFs after an exit are the extra ones: they pay no owed refresh. A REF
            // at the limit pays the owed refresh whatever is open (the extra ones are owed only
            // before the next self-refresh entry): taken as an extra one it would leave the
            // count at the limit, and a second forced REF would follow at the end of its tRFC.
            wire extra_open = (extra_reg != {EXTRA_W{1'b0}});
            wire extra_pay = ref_hit && extra_open && !force_reg;
            wire ref_pays = ref_hit && !extra_pay;
            // A paying REF with nothing owed completes a group ahead of its interval; the next
            // expiries are taken from these REFs before they add an owed refresh.
            wire ref_ahead = ref_pays && (pend_reg == {PEND_W{1'b0}});
            wire expire_paid = expire && (ahead_reg != {GRP_W{1'b0}});
            // Owed count in REF commands of the new mode, rounded up, at a mode change.
            wire [CONV_W-1:0] pend_4x = {2'b00, pend_reg} << sh_old;
            wire [CONV_W-1:0] pend_conv = (pend_4x + conv_round) >> sh_new;
            wire [PEND_W-1:0] pend_conv_sat = (pend_conv > {2'b00, PEND_MAX}) ? PEND_MAX :
                pend_conv[PEND_W-1:0];
            wire [ACC_W-1:0] acc_plus = acc_reg + ACC_STEP;

            // Interval timer: expires when a whole tREFI has passed, keeps the remainder; holds
            // in self-refresh.
            always @* begin
                expire   = 1'b0;
                acc_next = acc_plus;
                if (!run_c) begin
                    acc_next = {ACC_W{1'b0}};
                end else if (start || timer_restart) begin
                    acc_next = acc_start;
                end else if (in_sr) begin
                    acc_next = acc_reg;
                end else if (acc_plus >= {1'b0, refi_reg}) begin
                    expire   = 1'b1;
                    acc_next = acc_plus - {1'b0, refi_reg};
                end
            end

            // Owed refreshes: one per expiry, minus one per paying REF, saturating; frozen in
            // self-refresh (no expiry there, and no REF reaches a rank in self-refresh).
            always @* begin
                pend_next = pend_reg;
                if (!run_c) begin
                    pend_next = {PEND_W{1'b0}};
                end else if (start) begin
                    pend_next = start_pend_reg;
                end else if (mode_change) begin
                    pend_next = pend_conv_sat;
                end else if (expire && !ref_pays && !expire_paid) begin
                    if (pend_reg != PEND_MAX) begin
                        pend_next = pend_reg + PEND_ONE;
                    end
                end else if (ref_pays && !expire) begin
                    if (pend_reg != {PEND_W{1'b0}}) begin
                        pend_next = pend_reg - PEND_ONE;
                    end
                end
            end

            // Group of REFs since the last mode change (JESD79-4 "Changing Refresh Rate": an
            // even number of REF2x, a multiple of four REF4x, before the next change). The mode
            // changes only at an apply with every rank in self-refresh, so every entry is made
            // with the group complete (sre_block); the count restarts at the change and before
            // initialization (the MR3 write of INIT_SEQ sets the mode). Every REF counts,
            // the extra ones after an exit included (1 << mode of them keep the group).
            always @* begin
                grp_next = grp_reg;
                if (!init_done || mode_change) begin
                    grp_next = {GRP_W{1'b0}};
                end else if (ref_hit) begin
                    grp_next = (grp_reg + GRP_ONE) & grp_mask_reg;
                end
            end

            // REFs ahead: one more per REF that completes a group with nothing owed, one less
            // per expiry while some are ahead (that expiry adds no owed refresh). Cleared at a
            // mode change (the REFs ahead were of the old mode: more REFs, never fewer).
            always @* begin
                ahead_next = ahead_reg;
                if (!run_c || start || mode_change) begin
                    ahead_next = {GRP_W{1'b0}};
                end else if (ref_ahead && !expire) begin
                    if (ahead_reg != {GRP_W{1'b1}}) begin
                        ahead_next = ahead_reg + GRP_ONE;
                    end
                end else if (expire_paid && !ref_ahead) begin
                    ahead_next = ahead_reg - GRP_ONE;
                end
            end

            // Extra refreshes: 1 << mode from each self-refresh exit, one less per REF.
            always @* begin
                extra_next = extra_reg;
                if (!run_c) begin
                    extra_next = {EXTRA_W{1'b0}};
                end else if (sr_exit) begin
                    extra_next = extra_num_reg;
                end else if (extra_pay) begin
                    extra_next = extra_reg - EXTRA_ONE;
                end
            end

            // ZQCS owed after the programmed number of refreshes (periodic) and after each
            // exit. The one after an exit waits for an idle rank: the first commands after a wake
            // are the rank's traffic, not a further tZQCS on top of the extra REF.
            always @* begin
                zq_cnt_next  = zq_cnt_reg;
                zq_owed_next = zq_owed_reg;
                zq_exit_next = zq_exit_reg;
                if (!init_done || !cfg_zq_en) begin
                    zq_cnt_next  = {FW{1'b0}};
                    zq_owed_next = 1'b0;
                    zq_exit_next = 1'b0;
                end else if (zq_hit) begin
                    zq_cnt_next  = {FW{1'b0}};
                    zq_owed_next = 1'b0;
                    zq_exit_next = 1'b0;
                end else if (sr_exit) begin
                    zq_cnt_next  = {FW{1'b0}};
                    zq_owed_next = 1'b1;
                    zq_exit_next = !zq_owed_reg || zq_exit_reg;
                end else if (ref_hit) begin
                    if (({1'b0, zq_cnt_reg} + ZQ_ONE) >= {1'b0, cfg_zq_interval}) begin
                        zq_cnt_next  = {FW{1'b0}};
                        zq_owed_next = 1'b1;
                        zq_exit_next = 1'b0;
                    end else begin
                        zq_cnt_next = zq_cnt_reg + 16'd1;
                    end
                end
                zq_req_next = zq_owed_next && (!zq_exit_next || !rank_pend[gr]);
            end

            // ACT of the rank since its last REF: with work of the rank queued, an unforced REF
            // after a REF waits for one, so that the misses queued during the REF get their
            // rows opened before the next REF (after a REF no row is open, so no queued entry
            // is a row hit, and without this flag the owed and extra REFs would go back to
            // back, each requested while the previous one's tRFC runs and so started in the
            // scheduler before an urgent read that arrives meanwhile reaches the queue). A
            // self-refresh exit sets it: the first REF after an exit goes under tXSDLL.
            always @* begin
                act_seen_next = act_seen_reg;
                if (!run_c || ref_hit) begin
                    act_seen_next = 1'b0;
                end else if (act_hit || sr_exit) begin
                    act_seen_next = 1'b1;
                end
            end

            // Forced at the limit (force_at_reg >= 1); placed in an idle slot otherwise.
            // An owed refresh below the limit is not requested while an SRE of the rank is: it
            // goes into self-refresh with the owed count (JESD79-4 "Refresh Command"). The
            // extra ones wait for no queued row hit of the rank and, with work of it queued, an
            // ACT of it since its last REF (set by the exit: the first goes under tXSDLL,
            // before the first ACT).
            wire force_next = pend_next >= force_at_reg;
            // One refresh less than the limit owed with an expiry within five cycles. The power
            // manager shows an SRE only while sre_block was low in the cycle before, the
            // scheduler issues a shown SRE the cycle after its pick, and an expiry in the SRE's
            // own bus cycle still counts: an SRE shown in the two cycles before an expiry
            // would take the limit into self-refresh (refresh page, rule 2). So sre_block is
            // high from two cycles before the expiry: formed from acc_reg (not acc_next) and
            // registered, that takes a window of four cycles; five leave one to spare.
            wire acc_ahead = (acc_reg + ACC_AHEAD) >= {1'b0, refi_reg};
            wire limit_ahead_next = run_c && !in_sr && acc_ahead &&
                (pend_next >= force_at_m1_reg);
            wire owed_next = pend_next != {PEND_W{1'b0}};
            wire extra_open_next = (extra_next != {EXTRA_W{1'b0}});
            // An open group is completed in an idle slot, also while an SRE of the rank is
            // requested (a REF started before the request may open one; the SRE waits for it).
            wire grp_open_next = run_c && (grp_next != {GRP_W{1'b0}});
            wire due_next = owed_next || extra_open_next || grp_open_next;
            // Idle slot: nothing of the rank queued (REFs back to back while it stays so), or,
            // from half the limit owed, no queued entry of the rank a row hit and an ACT of the
            // rank since its last REF. A REF costs a queued miss tRFC against tRP + tRCD, a
            // queued hit tRFC, tRP, tRCD and its row (doc/units/refresh.rst, "Placement").
            // The flag is taken from the cycle after the ACT, when the queues' hit bits show it,
            // and not in the cycle of a REF.
            wire half_next = pend_next >= slot_at_reg;
            wire act_slot_next = act_seen_reg && act_seen_next;
            wire slot_next = !rank_pend[gr] || (half_next && !hit_pend && act_slot_next);
            wire idle_ref_next = owed_next && slot_next && !rank_sre_pend[gr];
            wire extra_ref_next = extra_open_next && !hit_pend && (!rank_pend[gr] || act_slot_next);
            wire grp_ref_next = grp_open_next && !rank_pend[gr];

            always @(posedge clk) begin
                if (rst) begin
                    run_reg    <= 1'b0;
                    sr_reg     <= 1'b0;
                    acc_reg    <= {ACC_W{1'b0}};
                    pend_reg   <= {PEND_W{1'b0}};
                    extra_reg  <= {EXTRA_W{1'b0}};
                    grp_reg    <= {GRP_W{1'b0}};
                    ahead_reg  <= {GRP_W{1'b0}};
                    force_reg  <= 1'b0;
                    req_reg    <= 1'b0;
                    due_reg    <= 1'b0;
                    sre_block_reg <= 1'b0;
                    zq_cnt_reg <= {FW{1'b0}};
                    zq_req_reg <= 1'b0;
                    zq_owed_reg <= 1'b0;
                    zq_exit_reg <= 1'b0;
                    act_seen_reg <= 1'b0;
                end else begin
                    run_reg    <= run_c;
                    sr_reg     <= in_sr;
                    acc_reg    <= acc_next;
                    pend_reg   <= pend_next;
                    extra_reg  <= extra_next;
                    grp_reg    <= grp_next;
                    ahead_reg  <= ahead_next;
                    force_reg  <= force_next;
                    req_reg    <= force_next || idle_ref_next || extra_ref_next || grp_ref_next;
                    due_reg    <= due_next || zq_owed_next;
                    sre_block_reg <= force_next || limit_ahead_next || extra_open_next ||
                        grp_open_next || zq_owed_next;
                    zq_cnt_reg <= zq_cnt_next;
                    zq_req_reg <= zq_req_next;
                    zq_owed_reg <= zq_owed_next;
                    zq_exit_reg <= zq_exit_next;
                    act_seen_reg <= act_seen_next;
                end
            end

            assign ref_req[gr]          = req_reg;
            assign ref_force[gr]        = force_reg;
            assign zq_req[gr]           = zq_req_reg;
            assign maint_due[gr]        = due_reg;
            assign sre_block[gr]        = sre_block_reg;
            // Status: saturated at 15 (4 bits per rank in REF_STATUS).
            assign ref_pending[gr*4+:4] = (pend_reg > STATUS_MAX) ? 4'd15 : pend_reg[3:0];
        end
    endgenerate

endmodule
