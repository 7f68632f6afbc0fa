// fl_power: power manager. One Q-channel per port (fl_power_qch: stop the port, wait for its
// accepted transactions to complete, accept and gate its core clock, or deny on timeout), one
// Q-channel for the controller (stop every port, drain every queue, the write buffer and the
// ROB, put every rank in self-refresh, accept and gate the unit clock), one low-power state
// machine per rank (fl_power_rank: power-down and self-refresh), the DFI low-power handshake
// around self-refresh of all ranks, and the request mux to the scheduler (rank 0 first).
// Quiesce is denied before initialization is done and when the drain does not finish within
// cfg_q_timeout cycles: work the controller cannot complete (a write burst whose data the
// master does not send) is never dropped.
// The scheduler closes open banks before PDE and SRE and fl_bank enforces every low-power
// timing, so this unit needs neither the timing set nor the bank state.
// Latency: Q-channel wake from self-refresh to SRX request about 4 cycles after QREQn rises
// (synchronizer not counted), plus the PHY's low-power release.
`include "fl_defs.vh"

module fl_power #(
    parameter integer NUM_PORTS = 6,
    parameter integer NUM_RANKS = 2
) (
    input  wire                        clk,
    input  wire                        rst,
    // configuration
    input  wire                        cfg_pd_en,
    input  wire [15:0]                 cfg_pd_idle,
    input  wire                        cfg_sr_en,
    input  wire [23:0]                 cfg_sr_idle,
    input  wire [15:0]                 cfg_q_timeout,
    input  wire                        cfg_cg_en,
    input  wire                        cfg_sw_sr_req,
    input  wire [3:0]                  cfg_lp_wakeup,
    input  wire                        init_done,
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
    output wire [NUM_PORTS-1:0]        port_stop,
    input  wire [NUM_PORTS-1:0]        port_idle,
    input  wire [NUM_PORTS-1:0]        port_wake,
    output reg  [NUM_PORTS-1:0]        port_clk_en,
    output reg                         unit_clk_en,
    // controller state
    input  wire [NUM_RANKS-1:0]        rank_pend,
    input  wire [NUM_RANKS-1:0]        ref_req,
    input  wire [NUM_RANKS-1:0]        zq_req,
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
    output wire [NUM_RANKS*3-1:0]      pwr_state,
    // DFI low power
    output reg                         dfi_lp_ctrl_req,
    output reg                         dfi_lp_data_req,
    output wire [3:0]                  dfi_lp_wakeup,
    input  wire                        dfi_lp_ack,
    output reg  [NUM_RANKS-1:0]        dfi_dram_clk_disable
);

    // ------------------------------------------------------------------ controller Q-channel
    wire ctrl_stop;
    wire ctrl_quiesced;
    wire all_sr;
    wire any_sr_exit;
    wire core_idle = rdq_empty && wrq_empty && wb_idle && rob_empty && sched_idle && dp_idle
                     && !scrub_busy && (&port_idle);
    reg  ctrl_sr_req_reg;

    fl_power_qch u_qch_ctrl (
        .clk           (clk),
        .rst           (rst),
        .cfg_q_timeout (cfg_q_timeout),
        .qreq_n        (qreq_n),
        .qaccept_n     (qaccept_n),
        .qdeny         (qdeny),
        .qactive       (qactive),
        .active        (!core_idle || (|port_wake)),
        .deny          (!init_done),
        .done          (core_idle && all_sr),
        .wake_done     (!all_sr && !any_sr_exit),
        .stop          (ctrl_stop),
        .quiesced      (ctrl_quiesced)
    );

    // Self-refresh is requested for the controller quiesce once everything has drained, and
    // held until QREQn rises.
    always @(posedge clk) begin
        if (rst) begin
            ctrl_sr_req_reg <= 1'b0;
        end else begin
            ctrl_sr_req_reg <= ctrl_stop && qreq_n == 1'b0 && (core_idle || ctrl_sr_req_reg);
        end
    end

    // ------------------------------------------------------------------ port Q-channels
    wire [NUM_PORTS-1:0] p_stop;
    wire [NUM_PORTS-1:0] p_quiesced;

    genvar gp;
    generate
        for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_port
            fl_power_qch u_qch (
                .clk           (clk),
                .rst           (rst),
                .cfg_q_timeout (cfg_q_timeout),
                .qreq_n        (s_qreq_n[gp]),
                .qaccept_n     (s_qaccept_n[gp]),
                .qdeny         (s_qdeny[gp]),
                .qactive       (s_qactive[gp]),
                .active        (!port_idle[gp] || port_wake[gp]),
                .deny          (!init_done),
                .done          (port_idle[gp]),
                .wake_done     (1'b1),
                .stop          (p_stop[gp]),
                .quiesced      (p_quiesced[gp])
            );
        end
    endgenerate

    assign port_stop = p_stop | {NUM_PORTS{ctrl_stop}};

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

    // ------------------------------------------------------------------ ranks
    wire [NUM_RANKS-1:0]        r_req_valid;
    wire [NUM_RANKS*4-1:0]      r_req_type;
    wire [NUM_RANKS-1:0]        r_in_sr;
    wire [NUM_RANKS-1:0]        r_exit_sr;
    wire [NUM_RANKS-1:0]        r_done;
    wire                        lp_ok_exit;
    wire                        lp_ok_entry;
    wire                        grant_rank;

    // While the controller drains for a quiesce, ranks stay out of power-down so that the
    // drain completes; afterwards the self-refresh request takes over.
    wire ctrl_stop_pend = ctrl_stop && !ctrl_sr_req_reg && !core_idle;

    // Rank 0 first when neither is held. The scheduler picks a request a cycle before it
    // issues it and raises ready in the issue cycle, so the granted rank (and with it the
    // payload) is held from the first cycle of a request until its ready: a rank-0 request
    // that appears meanwhile must not take the other rank's ready as its own.
    assign pwr_req_valid = |r_req_valid;
    assign pwr_req_rank  = grant_rank;
    generate
        if (NUM_RANKS > 1) begin : g_mux_two
            reg  hold_reg;
            reg  hold_rank_reg;
            wire hold_ok = hold_reg && r_req_valid[hold_rank_reg];

            assign grant_rank   = hold_ok ? hold_rank_reg : !r_req_valid[0];
            assign pwr_req_type = grant_rank ? r_req_type[7:4] : r_req_type[3:0];

            always @(posedge clk) begin
                if (rst) begin
                    hold_reg      <= 1'b0;
                    hold_rank_reg <= 1'b0;
                end else begin
                    hold_reg      <= pwr_req_valid && !pwr_req_ready;
                    hold_rank_reg <= grant_rank;
                end
            end
        end else begin : g_mux_one
            assign grant_rank   = 1'b0;
            assign pwr_req_type = r_req_type[3:0];
        end
    endgenerate

    genvar gr;
    generate
        for (gr = 0; gr < NUM_RANKS; gr = gr + 1) begin : g_rank
            localparam [0:0] RANK_ID = gr;
            assign r_done[gr] = pwr_req_ready && (pwr_req_rank == RANK_ID);

            fl_power_rank u_rank (
                .clk          (clk),
                .rst          (rst),
                .enable       (init_done),
                .cfg_pd_en    (cfg_pd_en),
                .cfg_pd_idle  (cfg_pd_idle),
                .cfg_sr_en    (cfg_sr_en),
                .cfg_sr_idle  (cfg_sr_idle),
                .sr_force     (cfg_sw_sr_req || ctrl_sr_req_reg),
                .pending      (rank_pend[gr] || ctrl_stop_pend),
                .maint_due    (ref_req[gr] || zq_req[gr]),
                .req_valid    (r_req_valid[gr]),
                .req_type     (r_req_type[gr*4 +: 4]),
                .req_done     (r_done[gr]),
                .lp_ok        (lp_ok_exit),
                .in_sr        (r_in_sr[gr]),
                .block        (rank_block[gr]),
                .want_exit_sr (r_exit_sr[gr]),
                .state_code   (pwr_state[gr*3 +: 3])
            );
        end
    endgenerate

    assign rank_sr     = r_in_sr;
    assign all_sr      = &r_in_sr;
    assign any_sr_exit = |r_exit_sr;

    // ------------------------------------------------------------------ DFI low power
    // The low-power request covers the interface once every rank is in self-refresh; it drops
    // as soon as one rank wants to leave, and SRX waits for the acknowledge to fall.
    assign lp_ok_exit    = !dfi_lp_ack && !dfi_lp_ctrl_req;
    assign lp_ok_entry   = dfi_lp_ack;
    assign dfi_lp_wakeup = cfg_lp_wakeup;

    always @(posedge clk) begin
        if (rst) begin
            dfi_lp_ctrl_req      <= 1'b0;
            dfi_lp_data_req      <= 1'b0;
            dfi_dram_clk_disable <= {NUM_RANKS{1'b0}};
        end else begin
            dfi_lp_ctrl_req      <= all_sr && !any_sr_exit;
            dfi_lp_data_req      <= all_sr && !any_sr_exit;
            dfi_dram_clk_disable <= {NUM_RANKS{all_sr && !any_sr_exit && lp_ok_entry}};
        end
    end

    initial begin
        if (NUM_RANKS < 1 || NUM_RANKS > 2 || NUM_PORTS < 1) begin
            $error("fl_power: NUM_RANKS must be 1 or 2, NUM_PORTS at least 1 (%m)");
            $finish;
        end
    end

endmodule
