// fl_power_rank: low-power state machine of one rank: automatic precharge power-down after
// cfg_pd_idle idle cycles, self-refresh after cfg_sr_idle idle cycles or on request (software,
// controller quiesce), exit on demand (work queued for the rank, a wake demand) or when the
// request drops. The idle counter restarts on activity (traffic from the ports) and on a wake
// demand. An entry also needs no queued work and hold_awake low; a power-down entry no owed
// maintenance (maint_due), a self-refresh entry none of the maintenance that must precede it
// (sre_block: refreshes owed below the postponement limit are carried into self-refresh).
// Commands (PDE, PDX, SRE, SRX) are requested from the scheduler with req_valid/req_type and
// complete with req_done (issued); an SRE not yet picked is withdrawn when sre_block rose.
// The scheduler precedes PDE and SRE by PREA; fl_bank enforces tCKE, tXP, tCKESR, tXS, tXSDLL.
// Self-refresh entry and exit are bracketed by the DFI low-power handshake, owned by fl_power:
// lp_ok says the PHY released the interface and the clock has run for tCKSRX (exit allowed).
// Latency: an exit request reaches the scheduler in the cycle after the demand is seen (from
// power-down) or after lp_ok (from self-refresh).
// Clock gate: the idle counter holds once saturated (2^24 idle cycles, about 42 ms at 400 MHz,
// so in a long self-refresh or power-down) and runs on a gated clock whose enable is the
// counter's own change condition: not saturated, or a restart (activity, wake, not enabled,
// reset) in its cycle. Hazard: activity is work queued for the rank (an OR over the queue
// entries) and the ports' idle flags, a cone from other units into the gate's enable latch;
// it is the longest enable of the power manager. The state machine runs on clk.
`include "fl_defs.vh"

module fl_power_rank (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       test_en,       // forces the clock gate on
    input  wire                       enable,        // init done: manage the rank
    input  wire                       cfg_pd_en,
    input  wire [15:0]                cfg_pd_idle,
    input  wire                       cfg_sr_en,
    input  wire [23:0]                cfg_sr_idle,
    input  wire                       sr_force,      // software or quiesce: enter and stay
    input  wire                       pending,       // work queued for this rank
    input  wire                       activity,      // traffic from the ports for this rank
    input  wire                       wake,          // wake demand (exit from quiesce)
    input  wire                       maint_due,     // refresh or ZQ calibration owed
    input  wire                       sre_block,     // maintenance owed before an SRE
    input  wire                       hold_awake,    // no power-down or self-refresh entry
    // command request to the scheduler (through fl_power's request mux)
    output reg                        req_valid,
    output reg  [`FL_ROW_TYPE_W-1:0]  req_type,
    input  wire                       req_done,
    // DFI low-power handshake state from fl_power
    input  wire                       lp_ok,
    // state
    output wire                       in_sr,         // self-refresh entered (SRE issued)
    output wire                       block,         // no traffic to this rank
    output wire                       want_exit_sr,  // leaving self-refresh: release LP first
    output wire                       sre_pend,      // SRE requested, not yet issued
    output wire [2:0]                 state_code     // 0 active, 1 power-down, 2 self-refresh
);

    // States.
    localparam [2:0] R_ACTIVE = 3'd0;  // normal operation, idle counter running
    localparam [2:0] R_PD_ENTER = 3'd1;  // PDE requested
    localparam [2:0] R_PD = 3'd2;  // in precharge power-down
    localparam [2:0] R_PD_EXIT = 3'd3;  // PDX requested
    localparam [2:0] R_SR_ENTER = 3'd4;  // SRE requested
    localparam [2:0] R_SR = 3'd5;  // in self-refresh
    localparam [2:0] R_SR_EXIT = 3'd6;  // waiting for the LP release, then SRX requested

    reg  [2:0]  state_reg;
    reg  [2:0]  state_next;
    reg  [23:0] idle_reg;

    wire pd_due = cfg_pd_en && (idle_reg >= {8'd0, cfg_pd_idle});
    wire sr_due = sr_force || (cfg_sr_en && idle_reg >= cfg_sr_idle);
    // sr_exit_reg: the first cycle back in R_ACTIVE after an SRX. fl_refresh sees the exit
    // a cycle late (its sr_exit is this rank's in_sr falling), so its sre_block and maint_due
    // (the extra REF and the ZQCS now owed) rise only in the second cycle; no entry is made in
    // the first (JESD79-4 "Self-Refresh Operation": a REF between an exit and the next entry).
    reg  sr_exit_reg;
    // sre_block of the cycle before: the SRE request is shown only while it is low, from
    // registers only (fl_refresh raises sre_block early enough for that, see there).
    reg  sre_block_seen_reg;
    wire entry_ok = enable && !pending && !wake && !hold_awake && !sr_exit_reg;
    wire pd_ok = entry_ok && !maint_due;
    wire sr_ok = entry_ok && !sre_block;

    // Idle counter: cycles without activity, saturating. Owed maintenance and scrub reads are
    // no activity: they leave power-down and delay an entry, but do not restart the count, or
    // self-refresh would never be reached with sr_idle above tREFI or a background scrub on.
    localparam [23:0] IDLE_MAX = 24'hFF_FFFF;
    wire              idle_restart = rst || activity || wake || !enable;
    wire              idle_clk;

    fl_clk_gate u_idle_cg (
        .clk_in  (clk),
        .en      (idle_restart || idle_reg != IDLE_MAX),
        .test_en (test_en),
        .clk_out (idle_clk)
    );

    always @(posedge idle_clk) begin
        if (idle_restart) begin
            idle_reg <= 24'd0;
        end else if (idle_reg != IDLE_MAX) begin
            idle_reg <= idle_reg + 24'd1;
        end
    end

    always @* begin
        state_next = state_reg;
        case (state_reg)
            R_ACTIVE: begin
                if (sr_ok && sr_due) begin
                    state_next = R_SR_ENTER;
                end else if (pd_ok && pd_due) begin
                    state_next = R_PD_ENTER;
                end
            end
            R_PD_ENTER: begin
                if (req_done) begin
                    state_next = R_PD;
                end
            end
            R_PD: begin
                // Leave power-down for work, a wake demand, owed maintenance, or on the way to
                // self-refresh.
                if (pending || wake || maint_due || sr_due) begin
                    state_next = R_PD_EXIT;
                end
            end
            R_PD_EXIT: begin
                if (req_done) begin
                    state_next = R_ACTIVE;
                end
            end
            R_SR_ENTER: begin
                // Withdrawn when maintenance that must precede the entry became owed while
                // the SRE waited for its pick (sre_block seen in the cycle before: not shown
                // in this one): the forced REF goes and the entry is decided again. A pick in
                // the cycle before is acknowledged now (req_done) and the SRE is issued.
                if (req_done) begin
                    state_next = R_SR;
                end else if (sre_block_seen_reg) begin
                    state_next = R_ACTIVE;
                end
            end
            R_SR: begin
                if (pending || wake || !sr_due) begin
                    state_next = R_SR_EXIT;
                end
            end
            R_SR_EXIT: begin
                if (req_done) begin
                    state_next = R_ACTIVE;
                end
            end
            default: state_next = R_ACTIVE;
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            state_reg          <= R_ACTIVE;
            sr_exit_reg        <= 1'b0;
            sre_block_seen_reg <= 1'b0;
        end else begin
            state_reg          <= state_next;
            sr_exit_reg        <= (state_reg == R_SR_EXIT) && req_done;
            sre_block_seen_reg <= sre_block;
        end
    end

    // Command requests: SRX only once the PHY has released the low-power state.
    always @* begin
        req_valid = 1'b0;
        req_type  = `FL_ROW_NOP;
        case (state_reg)
            R_PD_ENTER: begin
                req_valid = 1'b1;
                req_type  = `FL_ROW_PDE;
            end
            R_PD_EXIT: begin
                req_valid = 1'b1;
                req_type  = `FL_ROW_PDX;
            end
            R_SR_ENTER: begin
                req_valid = !sre_block_seen_reg;
                req_type  = `FL_ROW_SRE;
            end
            R_SR_EXIT: begin
                req_valid = lp_ok;
                req_type  = `FL_ROW_SRX;
            end
            default: ;
        endcase
    end

    wire in_pd = (state_reg == R_PD) || (state_reg == R_PD_EXIT);
    assign in_sr        = (state_reg == R_SR) || (state_reg == R_SR_EXIT);
    assign block        = (state_reg != R_ACTIVE);
    assign want_exit_sr = (state_reg == R_SR_EXIT);
    assign sre_pend     = (state_reg == R_SR_ENTER);
    assign state_code   = in_sr ? 3'd2 : (in_pd ? 3'd1 : 3'd0);

endmodule
