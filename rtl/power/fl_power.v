// fl_power: power manager. One Q-channel per port (fl_power_qch: stop the port, wait for its
// accepted transactions to complete, accept and gate its core clock, or deny on timeout), one
// for the controller (stop every port, drain every queue, the write buffer and the ROB, put
// every rank in self-refresh, accept and gate the unit clock; an exit wakes every rank), one
// low-power state machine per rank (fl_power_rank: power-down and self-refresh), the DFI
// low-power handshake, the DRAM clock stop around self-refresh of all ranks (tCKSRE after the
// last SRE, tCKSRX before the first SRX) and the request mux to the scheduler (rank 0 first).
// A controller quiesce waits for initialization (timeout not counted); a drain not finished in
// cfg_q_timeout cycles is denied (work never dropped). Registered: port_stop (into the port
// clocks); ctrl_sleep (every rank in self-refresh, nothing to do: the units' clock gates);
// maint_hold (no new scrub work from the controller quiesce request to the end of its wake,
// or while a frequency change is busy). The scheduler closes banks before PDE and SRE and
// fl_bank enforces the low-power timing; tCKSRE and tCKSRX are counted here.
// The frequency change sequencer (fl_power_freq) uses the same paths: port_stop and the drain,
// the self-refresh request, the clock stop; while it is busy every Q-channel denies.
// Latency: Q-channel wake from self-refresh to SRX request about 4 cycles after QREQn rises
// (synchronizer not counted), plus the larger of the PHY's low-power release and tCKSRX.
// Clock gates in fl_power_rank (idle counter) and fl_power_freq; test_en forces them on.
`include "fl_defs.vh"

module fl_power #(
    parameter integer NUM_PORTS = 6,
    parameter integer NUM_RANKS = 2
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        test_en,        // forces the clock gates on
    // configuration (only tCKSRE and tCKSRX are used from the timing set)
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`FL_TM_W-1:0]         cfg_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        cfg_pd_en,
    input  wire [15:0]                 cfg_pd_idle,
    input  wire                        cfg_sr_en,
    input  wire [23:0]                 cfg_sr_idle,
    input  wire [15:0]                 cfg_q_timeout,
    input  wire                        cfg_cg_en,
    input  wire                        cfg_sw_sr_req,
    input  wire [3:0]                  cfg_lp_wakeup,
    input  wire                        init_done,
    input  wire                        hold_awake,     // no power-down or self-refresh entry
    // Q-channel per port (QREQn synchronized at the top)
    input  wire [NUM_PORTS-1:0]        s_qreq_n,
    output wire [NUM_PORTS-1:0]        s_qaccept_n,
    output wire [NUM_PORTS-1:0]        s_qdeny,
    output wire [NUM_PORTS-1:0]        s_qactive,
    // Q-channel of the controller
    input  wire                        qreq_n,
    output wire                        qaccept_n,
    output wire                        qdeny,
    output wire                        qactive,
    // ports
    output reg  [NUM_PORTS-1:0]        port_stop,
    input  wire [NUM_PORTS-1:0]        port_idle,
    input  wire [NUM_PORTS-1:0]        port_wake,
    output reg  [NUM_PORTS-1:0]        port_clk_en,
    output reg                         unit_clk_en,
    // Every rank in self-refresh and nothing to do (registered): the scheduler, bank, refresh,
    // DFI datapath and init clocks may stop (cfg_cg_en)
    output reg                         ctrl_sleep,
    // No new scrub read or write-back (registered): controller channel out of RUN (its request
    // seen, not denied) until the wake is done, or a frequency change busy
    output reg                         maint_hold,
    // controller state
    input  wire [NUM_RANKS-1:0]        rank_pend,      // work queued for the rank
    input  wire [NUM_RANKS-1:0]        maint_due,      // refresh or ZQCS owed (fl_refresh)
    input  wire [NUM_RANKS-1:0]        sre_block,      // owed before an SRE (fl_refresh)
    input  wire                        rdq_empty,
    input  wire                        wrq_empty,
    input  wire                        wb_idle,
    input  wire                        rob_empty,
    input  wire                        sched_idle,
    input  wire                        dp_idle,
    input  wire                        scrub_busy,
    // requests to the scheduler
    output wire                        pwr_req_valid,
    output wire [`FL_ROW_TYPE_W-1:0]   pwr_req_type,
    output wire                        pwr_req_rank,
    input  wire                        pwr_req_ready,
    output wire [NUM_RANKS-1:0]        rank_block,
    output wire [NUM_RANKS-1:0]        rank_sr,
    output wire [NUM_RANKS-1:0]        rank_sre_pend,  // SRE requested (to fl_refresh)
    output wire [NUM_RANKS*3-1:0]      pwr_state,
    // DFI low power
    output reg                         dfi_lp_ctrl_req,
    output reg                         dfi_lp_data_req,
    output wire [3:0]                  dfi_lp_wakeup,
    input  wire                        dfi_lp_ack,
    output reg  [NUM_RANKS-1:0]        dfi_dram_clk_disable,
    // frequency change (fl_power_freq; registers in fl_regs)
    input  wire                        cfg_freq_req,     // pulse: FREQ_CTRL.req
    input  wire                        cfg_freq_target,
    input  wire [4:0]                  cfg_freq0,
    input  wire [4:0]                  cfg_freq1,
    input  wire [7:0]                  cfg_freq_timeout,
    input  wire                        freq_set_bad,     // checked set refused
    input  wire                        init_list_owed,   // post-apply list owed to a rank
    output wire                        freq_busy,
    output wire                        freq_active,
    output wire                        freq_sel,
    output wire                        freq_list,
    output wire                        freq_load,
    output wire                        ev_freq_done,
    output wire                        ev_freq_refused,
    output wire                        ev_freq_timeout,
    output wire                        freq_ref_restart, // pulse: refresh timers restart
    output wire                        freq_phy_busy,    // PHY handshake running
    output wire                        freq_init_start,  // dfi_init_start of the change
    input  wire                        dfi_init_complete,
    output wire [4:0]                  dfi_frequency
);

    // ------------------------------------------------------------------ controller Q-channel
    wire ctrl_stop;
    wire ctrl_quiesced;
    wire ctrl_waking;
    wire all_sr;
    wire any_sr_exit;
    wire [NUM_PORTS-1:0] p_stop;
    wire [NUM_PORTS-1:0] p_quiesced;
    wire freq_port_hold;
    wire freq_sr_req;
    wire freq_sr_hold;
    wire freq_wake;
    // A port is drained only once the registered port_stop is high and the port reports idle
    // under it: port_idle of the first stop cycle is the one of a running port.
    wire [NUM_PORTS-1:0] port_drained = port_idle & port_stop;
    wire queues_idle = rdq_empty && wrq_empty && wb_idle && rob_empty && sched_idle && dp_idle
                       && !scrub_busy;
    wire core_idle = queues_idle && (&port_idle);
    wire core_drained = queues_idle && (&port_drained);
    reg  ctrl_sr_req_reg;
    // The wake of a controller quiesce is done: not every rank in self-refresh, none leaving it.
    wire ctrl_wake_done = !all_sr && !any_sr_exit;

    fl_power_qch u_qch_ctrl (
        .clk           (clk),
        .rst           (rst),
        .cfg_q_timeout (cfg_q_timeout),
        .qreq_n        (qreq_n),
        .qaccept_n     (qaccept_n),
        .qdeny         (qdeny),
        .qactive       (qactive),
        .active        (!core_idle || (|port_wake)),
        .hold          (!init_done),
        .deny          (freq_busy),
        .done          (core_drained && all_sr && !any_sr_exit),
        .wake_done     (ctrl_wake_done),
        .stop          (ctrl_stop),
        .quiesced      (ctrl_quiesced),
        .waking        (ctrl_waking)
    );

    // Self-refresh is requested for the controller quiesce once everything has drained, and
    // held until QREQn rises.
    always @(posedge clk) begin
        if (rst) begin
            ctrl_sr_req_reg <= 1'b0;
        end else begin
            ctrl_sr_req_reg <= ctrl_stop && qreq_n == 1'b0 && (core_drained || ctrl_sr_req_reg);
        end
    end

    // Maintenance hold. With QREQn low in RUN the channel is in REQUEST in the next cycle, and
    // EXIT goes to RUN with wake_done, so the register is high exactly while the channel is in
    // REQUEST, STOPPED or EXIT (plus the first DENIED cycle). Hazard: without it a scrub read
    // queued in STOPPED wakes a rank (its pending term), whatever CTRL.cg_en: the unit clock
    // stops only with CTRL.cg_en, and the SoC may stop the controller's clock in STOPPED.
    always @(posedge clk) begin
        if (rst) begin
            maint_hold <= 1'b1;
        end else begin
            maint_hold <= (!qreq_n && !qdeny) || (ctrl_stop && !(ctrl_waking && ctrl_wake_done))
                          || freq_busy;
        end
    end

    // ------------------------------------------------------------------ port Q-channels
    genvar gp;
    generate
        for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_port
            /* verilator lint_off UNUSEDSIGNAL */
            // A port's exit needs no wake-up: the EXIT state lasts one cycle.
            wire p_waking;
            /* verilator lint_on UNUSEDSIGNAL */

            fl_power_qch u_qch (
                .clk           (clk),
                .rst           (rst),
                .cfg_q_timeout (cfg_q_timeout),
                .qreq_n        (s_qreq_n[gp]),
                .qaccept_n     (s_qaccept_n[gp]),
                .qdeny         (s_qdeny[gp]),
                .qactive       (s_qactive[gp]),
                .active        (!port_idle[gp] || port_wake[gp]),
                .hold          (1'b0),
                .deny          (freq_busy),
                .done          (port_drained[gp]),
                .wake_done     (1'b1),
                .stop          (p_stop[gp]),
                .quiesced      (p_quiesced[gp]),
                .waking        (p_waking)
            );
        end
    endgenerate

    // port_stop crosses into the port clocks: a register, never a decode of the state. High in
    // reset: every channel leaves reset in STOPPED or EXIT, both of which stop the port.
    always @(posedge clk) begin
        if (rst) begin
            port_stop <= {NUM_PORTS{1'b1}};
        end else begin
            port_stop <= p_stop | {NUM_PORTS{ctrl_stop || freq_port_hold}};
        end
    end

    // Clock enables, registered: a port's core clock stops only when it is quiescent; the
    // unit clock only when the whole controller is.
    always @(posedge clk) begin
        if (rst) begin
            port_clk_en <= {NUM_PORTS{1'b1}};
            unit_clk_en <= 1'b1;
        end else begin
            port_clk_en <= ~({NUM_PORTS{cfg_cg_en}} & (p_quiesced | {NUM_PORTS{ctrl_quiesced}}));
            unit_clk_en <= !(cfg_cg_en && ctrl_quiesced);
        end
    end

    // Controller sleep: every rank in self-refresh with no exit under way, no power request
    // open, every port idle with no request pending at its pins, every queue, the write
    // buffer, the ROB, the scheduler, the DFI datapath and the scrubber idle, and no
    // post-apply mode-register list running. It covers the controller quiesce (which ends in
    // that state) and self-refresh entered from the idle timer or by software. Hazard: it is
    // one cycle late on each of its terms, so the top level adds the events that a sleeping
    // unit must see in their own cycle (arbiter grants, pulses from the register file, PHY
    // requests) to the clock-gate enables; work reaches the queues at least two cycles after
    // a port stops being idle, by which time the clocks run. The power manager itself never
    // sleeps: it owns the wake-up (SRX requests, DFI low-power handshake, tCKSRX).
    always @(posedge clk) begin
        if (rst) begin
            ctrl_sleep <= 1'b0;
        end else begin
            ctrl_sleep <= cfg_cg_en && all_sr && !any_sr_exit && !pwr_req_valid && core_idle &&
                !(|port_wake) && !hold_awake;
        end
    end

    // ------------------------------------------------------------------ ranks
    wire [NUM_RANKS-1:0]        r_req_valid;
    wire [NUM_RANKS*4-1:0]      r_req_type;
    wire [NUM_RANKS-1:0]        r_in_sr;
    wire [NUM_RANKS-1:0]        r_exit_sr;
    wire [NUM_RANKS-1:0]        r_done;
    wire                        lp_ok_exit;
    wire                        lp_ok_entry;
    wire                        grant_rank;
    wire                        shown_rank;     // rank of the request shown the cycle before

    // While the controller drains for a quiesce, ranks stay out of power-down so that the
    // drain completes; afterwards the self-refresh request takes over. A rank already in
    // self-refresh stays there (it has nothing to drain; queued work wakes it by itself).
    wire ctrl_stop_pend = ctrl_stop && !ctrl_sr_req_reg && !core_drained;

    // Activity for the idle counters: work queued for the rank counts unless it can only be the
    // scrubber's (scrubber busy, every port idle): scrub reads do not keep a rank awake.
    wire port_traffic = !(&port_idle) || !scrub_busy;

    // Rank 0 first when neither is held. The scheduler picks a request a cycle before it
    // issues it and raises ready in the issue cycle, so the granted rank (and with it the
    // payload) is held from the first cycle of a request until its pick, and ready belongs to
    // the rank shown in the cycle before (a rank-0 request that appears meanwhile must not take
    // the other rank's ready as its own). In the ready cycle the finished request is no longer
    // shown and the next one (the other rank's SRX after a wake) is offered at once: the
    // scheduler takes it in that cycle, and two requests issue in consecutive cycles.
    wire [NUM_RANKS-1:0] r_req_open = r_req_valid & ~r_done;

    assign pwr_req_valid = |r_req_open;
    assign pwr_req_rank  = grant_rank;
    generate
        if (NUM_RANKS > 1) begin : g_mux_two
            reg  hold_reg;
            reg  hold_rank_reg;
            wire hold_ok = hold_reg && r_req_open[hold_rank_reg];

            assign grant_rank   = hold_ok ? hold_rank_reg : !r_req_open[0];
            assign pwr_req_type = grant_rank ? r_req_type[7:4] : r_req_type[3:0];
            assign shown_rank   = hold_rank_reg;

            always @(posedge clk) begin
                if (rst) begin
                    hold_reg      <= 1'b0;
                    hold_rank_reg <= 1'b0;
                end else begin
                    hold_reg      <= pwr_req_valid;
                    hold_rank_reg <= grant_rank;
                end
            end
        end else begin : g_mux_one
            assign grant_rank   = 1'b0;
            assign pwr_req_type = r_req_type[3:0];
            assign shown_rank   = 1'b0;
        end
    endgenerate

    genvar gr;
    generate
        for (gr = 0; gr < NUM_RANKS; gr = gr + 1) begin : g_rank
            localparam [0:0] RANK_ID = gr;
            assign r_done[gr] = pwr_req_ready && (shown_rank == RANK_ID);

            fl_power_rank u_rank (
                .clk          (clk),
                .rst          (rst),
                .test_en      (test_en),
                .enable       (init_done),
                .cfg_pd_en    (cfg_pd_en),
                .cfg_pd_idle  (cfg_pd_idle),
                .cfg_sr_en    (cfg_sr_en),
                .cfg_sr_idle  (cfg_sr_idle),
                .sr_force     (cfg_sw_sr_req || ctrl_sr_req_reg || freq_sr_req),
                .pending      ((rank_pend[gr] || (ctrl_stop_pend && !r_in_sr[gr]))
                               && !(freq_sr_hold && r_in_sr[gr])),
                .activity     (rank_pend[gr] && port_traffic),
                .wake         (ctrl_waking || freq_wake),
                .maint_due    (maint_due[gr]),
                .sre_block    (sre_block[gr]),
                .hold_awake   (hold_awake),
                .req_valid    (r_req_valid[gr]),
                .req_type     (r_req_type[gr*4 +: 4]),
                .req_done     (r_done[gr]),
                .lp_ok        (lp_ok_exit),
                .in_sr        (r_in_sr[gr]),
                .block        (rank_block[gr]),
                .want_exit_sr (r_exit_sr[gr]),
                .sre_pend     (rank_sre_pend[gr]),
                .state_code   (pwr_state[gr*3 +: 3])
            );
        end
    endgenerate

    assign rank_sr     = r_in_sr;
    assign all_sr      = &r_in_sr;
    assign any_sr_exit = |r_exit_sr;

    // ------------------------------------------------------------------ frequency change
    fl_power_freq u_freq (
        .clk              (clk),
        .rst              (rst),
        .test_en          (test_en),
        .cfg_freq_req     (cfg_freq_req),
        .cfg_freq_target  (cfg_freq_target),
        .cfg_freq0        (cfg_freq0),
        .cfg_freq1        (cfg_freq1),
        .cfg_freq_timeout (cfg_freq_timeout),
        .set_bad          (freq_set_bad),
        .init_done        (init_done),
        .ctrl_stop        (ctrl_stop),
        .core_drained     (core_drained),
        .list_busy        (hold_awake || init_list_owed),
        .all_sr           (all_sr),
        .any_sr           (|r_in_sr),
        .any_sr_exit      (any_sr_exit),
        .clk_stopped      (&dfi_dram_clk_disable),
        .port_hold        (freq_port_hold),
        .sr_req           (freq_sr_req),
        .sr_hold          (freq_sr_hold),
        .wake             (freq_wake),
        .busy             (freq_busy),
        .active           (freq_active),
        .sel              (freq_sel),
        .list             (freq_list),
        .load             (freq_load),
        .ev_done          (ev_freq_done),
        .ev_refused       (ev_freq_refused),
        .ev_timeout       (ev_freq_timeout),
        .ref_restart      (freq_ref_restart),
        .phy_busy         (freq_phy_busy),
        .dfi_init_start   (freq_init_start),
        .dfi_init_complete(dfi_init_complete),
        .dfi_frequency    (dfi_frequency)
    );

    // ------------------------------------------------------------------ DFI low power
    // The low-power request covers the interface once every rank is in self-refresh; it drops
    // as soon as one rank wants to leave. The DRAM clock stops once the PHY acknowledged and
    // tCKSRE has passed since the last SRE; SRX waits for the acknowledge to fall and for
    // tCKSRX of running clock, both counted in core cycles. tCKSRE: ceil(nCK / 4) + 1 from the
    // cycle in_sr rises (the cycle after SRE is on the command bus; the DFI stage drives it one
    // cycle later still), so the count only errs long. tCKSRX: ceil(nCK / 4) - 2 (at least 0)
    // from the cycle the clock enable is driven: an SRX requested in cycle c reaches the DFI
    // in c + 3 at the earliest (stage 1 and 2 of the scheduler, the DFI register), so SRX comes
    // at least ceil(nCK / 4) + 1 cycles after the clock restarts and the wake is not lengthened.
    localparam integer FW = `FL_TM_FW;
    localparam [FW-1:0] CYC_ONE = 16'd1;
    localparam [FW-1:0] SRX_PIPE = 16'd2;

    wire [FW-1:0] t_cksre = cfg_timing[`FL_TM(`FL_T_CKSRE)];
    wire [FW-1:0] t_cksrx = cfg_timing[`FL_TM(`FL_T_CKSRX)];
    reg  [FW-1:0] cksre_cyc_reg;
    reg  [FW-1:0] cksrx_cyc_reg;
    reg  [FW-1:0] cksre_cnt_reg;
    reg  [FW-1:0] cksrx_cnt_reg;
    wire          lp_entry = all_sr && !any_sr_exit;
    wire          cksre_done = (cksre_cnt_reg == {FW{1'b0}});
    wire          cksrx_done = (cksrx_cnt_reg == {FW{1'b0}});
    wire [FW-1:0] cksrx_ceil = {2'b00, t_cksrx[FW-1:2]} + {{(FW - 1) {1'b0}}, |t_cksrx[1:0]};

    // Registered once; the timing set changes only in self-refresh or before initialization.
    always @(posedge clk) begin
        cksre_cyc_reg <= {2'b00, t_cksre[FW-1:2]} + {{(FW - 1) {1'b0}}, |t_cksre[1:0]} + CYC_ONE;
        cksrx_cyc_reg <= (cksrx_ceil > SRX_PIPE) ? (cksrx_ceil - SRX_PIPE) : {FW{1'b0}};
    end

    // tCKSRE: loaded while not every rank is in self-refresh, counts from the last SRE.
    always @(posedge clk) begin
        if (rst || !lp_entry) begin
            cksre_cnt_reg <= cksre_cyc_reg;
        end else if (!cksre_done) begin
            cksre_cnt_reg <= cksre_cnt_reg - CYC_ONE;
        end
    end

    // tCKSRX: loaded while the clock is stopped, counts from the cycle it restarts.
    always @(posedge clk) begin
        if (rst) begin
            cksrx_cnt_reg <= {FW{1'b0}};
        end else if (|dfi_dram_clk_disable) begin
            cksrx_cnt_reg <= cksrx_cyc_reg;
        end else if (!cksrx_done) begin
            cksrx_cnt_reg <= cksrx_cnt_reg - CYC_ONE;
        end
    end

    assign lp_ok_exit    = !dfi_lp_ack && !dfi_lp_ctrl_req && cksrx_done;
    assign lp_ok_entry   = dfi_lp_ack && cksre_done;
    assign dfi_lp_wakeup = cfg_lp_wakeup;

    always @(posedge clk) begin
        if (rst) begin
            dfi_lp_ctrl_req      <= 1'b0;
            dfi_lp_data_req      <= 1'b0;
            dfi_dram_clk_disable <= {NUM_RANKS{1'b0}};
        end else begin
            dfi_lp_ctrl_req      <= lp_entry;
            dfi_lp_data_req      <= lp_entry;
            dfi_dram_clk_disable <= {NUM_RANKS{lp_entry && lp_ok_entry}};
        end
    end

    initial begin
        if (NUM_RANKS < 1 || NUM_RANKS > 2 || NUM_PORTS < 1) begin
            $error("fl_power: NUM_RANKS must be 1 or 2, NUM_PORTS at least 1 (%m)");
            $finish;
        end
    end

endmodule
