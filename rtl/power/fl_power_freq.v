// fl_power_freq: DRAM frequency change sequencer (doc/units/power.rst, "Frequency change").
// On freq_req (FREQ_CTRL.req) for the other timing set: check it (set_bad, the register file's
// registered check of the set freq_sel names), hold the ports (port_hold, the quiesce path) until
// the controller has drained, put every rank in self-refresh (sr_req; sr_hold keeps ranks there),
// wait for the DRAM clock stop, run the DFI frequency-change handshake (dfi_frequency = target
// index, dfi_init_start until dfi_init_complete has fallen and risen again, or the time-out),
// load the target set (freq_load), wake the ranks (their exit runs the set's FSP_SEQ list and a
// ZQCL through fl_init while freq_list), then restart the refresh timers and reopen the ports.
// A request for the active set completes at once; one before initialization is refused; one
// while busy is ignored. busy denies every Q-channel request (fl_power).
// Latency: the check is read three cycles after the request; the handshake starts in the cycle
// after the clock stop is seen; freq_load is one cycle after dfi_init_complete rises again.
// Handshakes: dfi_init_start / dfi_init_complete (DFI specification, "Frequency Change
// Protocol"); all outputs are registers or state decodes.
// Clock gate: the state, the set registers and the counters run on a gated clock while a
// change is busy, in the cycle of a request (cfg_freq_req, a register of fl_regs_fsp) and
// while list is still high (its first idle cycle, so that it falls); in idle they hold. The
// counters are reloaded in the states before they are read (check wait in F_CHECK, time-out
// in F_CHECK to F_SRE, settle wait on the way to F_EXIT). The event pulses, dfi_init_start and
// dfi_frequency (which follows FREQ_CFG in idle) run on clk.
module fl_power_freq (
    input  wire       clk,
    input  wire       rst,
    input  wire       test_en,           // forces the clock gate on
    // ---------------------------------------------------------------- configuration (fl_regs)
    input  wire       cfg_freq_req,      // pulse: FREQ_CTRL.req written
    input  wire       cfg_freq_target,   // FREQ_CTRL.target, valid with the pulse
    input  wire [4:0] cfg_freq0,         // dfi_frequency index of set 0
    input  wire [4:0] cfg_freq1,         // dfi_frequency index of set 1
    input  wire [7:0] cfg_freq_timeout,  // units of 1,024 cycles, 0 = 256
    input  wire       set_bad,           // check of the set freq_sel names (registered)
    input  wire       init_done,
    // ---------------------------------------------------------------- controller state
    input  wire       ctrl_stop,         // controller Q-channel not running
    input  wire       core_drained,      // ports stopped and idle, queues and datapath idle
    input  wire       list_busy,         // post-apply list running or owed (fl_init)
    input  wire       all_sr,            // every rank in self-refresh
    input  wire       any_sr,            // some rank in self-refresh
    input  wire       any_sr_exit,       // some rank leaving self-refresh
    input  wire       clk_stopped,       // DRAM clock stopped, tCKSRE after the last SRE
    // ---------------------------------------------------------------- power manager controls
    output wire       port_hold,         // stop every port
    output wire       sr_req,            // put every rank in self-refresh
    output wire       sr_hold,           // no self-refresh exit
    output wire       wake,              // every rank leaves self-refresh
    // ---------------------------------------------------------------- register file
    output wire       busy,              // FREQ_STAT.busy
    output wire       active,            // FREQ_STAT.active: the set in T_ACTIVE
    output wire       sel,               // set checked and loaded: target while busy
    output wire       list,              // the post-apply list is the new set's FSP_SEQ
    output wire       load,              // pulse: load the target set
    output reg        ev_done,           // pulse: IRQ freq_done
    output reg        ev_refused,        // pulse: IRQ freq_refused
    output reg        ev_timeout,        // pulse: IRQ freq_timeout
    output reg        ref_restart,       // pulse: refresh interval timers restart
    // ---------------------------------------------------------------- DFI
    output wire       phy_busy,          // handshake running: dfi_init_complete low expected
    output reg        dfi_init_start,
    input  wire       dfi_init_complete,
    output reg  [4:0] dfi_frequency
);

    localparam [2:0] F_IDLE = 3'd0;  // no change
    localparam [2:0] F_CHECK = 3'd1;  // target selected, waiting for its registered check
    localparam [2:0] F_DRAIN = 3'd2;  // ports held, waiting for the controller to drain
    localparam [2:0] F_SRE = 3'd3;  // self-refresh requested, waiting for the clock stop
    localparam [2:0] F_PHY = 3'd4;  // dfi_init_start high, waiting for the PHY
    localparam [2:0] F_LOAD = 3'd5;  // target set loaded in this cycle
    localparam [2:0] F_EXIT = 3'd6;  // ranks leaving self-refresh, lists running

    localparam integer TMO_W = 19;  // 256 x 1,024 cycles at most
    localparam [1:0] CHECK_WAIT = 2'd2;
    // After the load: T_ACTIVE, the bank checker's distances and its SRX readiness are three
    // registers deep, so the wake waits three cycles and no SRX is judged by the old set.
    localparam [1:0] SETTLE_WAIT = 2'd3;

    reg  [      2:0] state_reg;
    reg  [      2:0] state_next;
    reg              active_reg;
    reg              target_reg;
    reg              ack_seen_reg;  // dfi_init_complete fell during the handshake
    reg              list_reg;
    reg              loaded_reg;  // this change loaded the target (not timed out)
    reg  [      1:0] check_cnt_reg;
    reg  [      1:0] settle_cnt_reg;  // cycles in F_EXIT, up to SETTLE_WAIT
    reg  [TMO_W-1:0] tmo_reg;
    wire             fsm_clk;

    fl_clk_gate u_cg (
        .clk_in  (clk),
        .en      (rst || state_reg != F_IDLE || cfg_freq_req || list_reg),
        .test_en (test_en),
        .clk_out (fsm_clk)
    );

    wire             req_other = cfg_freq_req && init_done && (cfg_freq_target != active_reg);
    wire             check_ready = (check_cnt_reg == CHECK_WAIT);
    wire             tmo_zero = (tmo_reg == {TMO_W{1'b0}});
    wire             phy_done = ack_seen_reg && dfi_init_complete;
    // After a time-out the change ends with the wake: the ranks leave self-refresh once the PHY
    // is ready again (fl_init holds every command while dfi_init_complete is low), so a PHY
    // that does not come back holds no port.
    wire             exit_done = !loaded_reg || (!any_sr && !list_busy);
    wire [      8:0] tmo_units = (cfg_freq_timeout == 8'd0) ? 9'd256 : {1'b0, cfg_freq_timeout};

    // ------------------------------------------------------------------ state
    always @* begin
        state_next = state_reg;
        case (state_reg)
            F_IDLE: begin
                if (req_other) begin
                    state_next = F_CHECK;
                end
            end
            F_CHECK: begin
                if (check_ready) begin
                    state_next = set_bad ? F_IDLE : F_DRAIN;
                end
            end
            F_DRAIN: begin
                // A controller quiesce in progress or accepted finishes first; a new one is
                // denied while busy.
                if (core_drained && !list_busy && !ctrl_stop) begin
                    state_next = F_SRE;
                end
            end
            F_SRE: begin
                if (all_sr && !any_sr_exit && clk_stopped) begin
                    state_next = F_PHY;
                end
            end
            F_PHY: begin
                if (phy_done) begin
                    state_next = F_LOAD;
                end else if (tmo_zero) begin
                    state_next = F_EXIT;
                end
            end
            F_LOAD: begin
                state_next = F_EXIT;
            end
            F_EXIT: begin
                // Entered at least three cycles before any rank can have left self-refresh (the
                // low-power release comes first), so fl_init has taken the list by then. Without
                // a load (time-out) one cycle: the wake.
                if (exit_done) begin
                    state_next = F_IDLE;
                end
            end
            default: state_next = F_IDLE;
        endcase
    end

    always @(posedge fsm_clk) begin
        if (rst) begin
            state_reg <= F_IDLE;
        end else begin
            state_reg <= state_next;
        end
    end

    // ------------------------------------------------------------------ sets and handshake
    always @(posedge fsm_clk) begin
        if (rst) begin
            active_reg   <= 1'b0;
            target_reg   <= 1'b0;
            list_reg     <= 1'b0;
            loaded_reg   <= 1'b0;
            ack_seen_reg <= 1'b0;
        end else begin
            if (state_reg == F_IDLE && req_other) begin
                target_reg <= cfg_freq_target;
            end
            if (state_reg == F_LOAD) begin
                active_reg <= target_reg;
            end
            list_reg     <= (state_reg == F_LOAD) || (list_reg && state_reg == F_EXIT);
            loaded_reg   <= (state_reg == F_LOAD) || (loaded_reg && state_reg == F_EXIT);
            ack_seen_reg <= (state_reg == F_PHY) && (ack_seen_reg || !dfi_init_complete);
        end
    end

    // Check wait: counts the cycles since the target was selected.
    always @(posedge fsm_clk) begin
        if (rst || state_reg != F_CHECK) begin
            check_cnt_reg <= 2'd0;
        end else if (!check_ready) begin
            check_cnt_reg <= check_cnt_reg + 2'd1;
        end
    end

    // Settle wait: counts the cycles in F_EXIT; no rank leaves self-refresh meanwhile.
    wire settling = (state_reg == F_EXIT) && loaded_reg && (settle_cnt_reg != SETTLE_WAIT);
    always @(posedge fsm_clk) begin
        if (rst || state_reg != F_EXIT) begin
            settle_cnt_reg <= 2'd0;
        end else if (settle_cnt_reg != SETTLE_WAIT) begin
            settle_cnt_reg <= settle_cnt_reg + 2'd1;
        end
    end

    // Handshake time-out: loaded while the clock stop is awaited, counts in F_PHY.
    always @(posedge fsm_clk) begin
        if (rst) begin
            tmo_reg <= {TMO_W{1'b0}};
        end else if (state_reg != F_PHY) begin
            tmo_reg <= {tmo_units, 10'd0};
        end else if (!tmo_zero) begin
            tmo_reg <= tmo_reg - {{(TMO_W - 1) {1'b0}}, 1'b1};
        end
    end

    // DFI: dfi_init_start from the handshake's first cycle until the PHY is back or the
    // time-out; dfi_frequency the target's index in that time, else the active set's.
    wire start_next = (state_next == F_PHY);
    wire freq_target_sel = (start_next || state_next == F_LOAD || state_reg == F_LOAD)
                           ? target_reg : active_reg;
    always @(posedge clk) begin
        if (rst) begin
            dfi_init_start <= 1'b0;
            dfi_frequency  <= 5'd0;
        end else begin
            dfi_init_start <= start_next;
            dfi_frequency  <= freq_target_sel ? cfg_freq1 : cfg_freq0;
        end
    end

    // Events.
    always @(posedge clk) begin
        if (rst) begin
            ev_done     <= 1'b0;
            ev_refused  <= 1'b0;
            ev_timeout  <= 1'b0;
            ref_restart <= 1'b0;
        end else begin
            ev_done     <= (state_reg == F_IDLE && cfg_freq_req && init_done && !req_other)
                           || (state_reg == F_EXIT && exit_done && loaded_reg);
            ev_refused  <= (state_reg == F_IDLE && cfg_freq_req && !init_done)
                           || (state_reg == F_CHECK && check_ready && set_bad);
            ev_timeout  <= (state_reg == F_PHY) && !phy_done && tmo_zero;
            ref_restart <= (state_reg == F_EXIT) && exit_done && loaded_reg;
        end
    end

    // ------------------------------------------------------------------ outputs
    assign busy      = (state_reg != F_IDLE);
    assign active    = active_reg;
    assign sel       = busy ? target_reg : active_reg;
    assign list      = list_reg;
    assign load      = (state_reg == F_LOAD);
    assign port_hold = busy && (state_reg != F_CHECK);
    assign sr_req    = (state_reg == F_SRE) || (state_reg == F_PHY) || (state_reg == F_LOAD);
    assign sr_hold   = sr_req || settling;
    assign wake      = (state_reg == F_EXIT) && any_sr && !settling;
    assign phy_busy  = (state_reg == F_PHY);

endmodule
