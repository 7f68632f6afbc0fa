// fl_qch_chk: AMBA Q-channel checker on the pins, for N device-side channels, sampled on the
// clock of the device's registers (the core clock of fl_ddrc). It watches QREQn, QACCEPTn,
// QDENY and QACTIVE at the pins and the AXI4 handshakes of the ports (their own port clocks);
// nothing of the design's internal state.
//
// Outstanding work (per port, counted on the port's clock from the pins, cleared by ARESETn):
// reads = AR handshakes - R handshakes with RLAST; writes = AW handshakes - B handshakes, write
// data = W handshakes with WLAST - B handshakes (AXI4 lets W come before AW), and a W burst
// whose first beats are taken but not its WLAST. Channel c covers the ports whose bit
// c * NUM_PORTS + p of PORT_MAP is set (a port's channel its port, the controller's every port).
//
// AMBA Low Power Interface Specification, Q-Channel: interface states (QREQn, QACCEPTn, QDENY)
// Q_RUN (1,1,0), Q_REQUEST (0,1,0), Q_STOPPED (0,0,0), Q_EXIT (1,0,0), Q_DENIED (0,1,1),
// Q_CONTINUE (1,1,1); QACCEPTn low with QDENY high is no state. Labels s_* are device rules,
// m_* controller rules (a failure there is a testbench bug), r_* the device reset rule.
// Device reset, judged against the reset the integration guide defines ("Resets"): QACCEPTn
// and QDENY are registers cleared by the synchronized core reset, so they are low from the
// RESET_LATENCY-th core clock edge at which the reset pin rst_n is low until the synchronized
// reset ends (rst low); rst covers the pin and the synchronized reset and disables the other
// rules from the pin's fall on.
// QREQn is asynchronous: a sample may show the device's answer and the controller's reaction
// to it together; the state sequence accepts that pair.
module fl_qch_chk #(
    parameter integer             N           = 1,
    parameter integer             NUM_PORTS   = 1,
    parameter [N*NUM_PORTS-1:0]   PORT_MAP    = {N * NUM_PORTS{1'b1}},
    parameter integer             QACTIVE_LAG = 6,
    // Core clock edges with the reset pin low until QACCEPTn and QDENY are low: the two stages
    // of the core reset synchronizer and the output register (integration guide, "Resets";
    // power manager unit page, "Q-channel", rule 1).
    parameter integer             RESET_LATENCY = 3
) (
    // device clock and reset (core domain): the reset pin (active low, asynchronous) and the
    // device's reset (the synchronized reset or the pin)
    input wire                 clk,
    input wire                 rst_n,
    input wire                 rst,
    // Q-channels, at the pins
    input wire [N-1:0]         qreq_n,
    input wire [N-1:0]         qaccept_n,
    input wire [N-1:0]         qdeny,
    input wire [N-1:0]         qactive,
    // AXI4 handshakes of the ports, each on its own clock
    input wire [NUM_PORTS-1:0] aclk,
    input wire [NUM_PORTS-1:0] aresetn,
    input wire [NUM_PORTS-1:0] arvalid,
    input wire [NUM_PORTS-1:0] arready,
    input wire [NUM_PORTS-1:0] rvalid,
    input wire [NUM_PORTS-1:0] rready,
    input wire [NUM_PORTS-1:0] rlast,
    input wire [NUM_PORTS-1:0] awvalid,
    input wire [NUM_PORTS-1:0] awready,
    input wire [NUM_PORTS-1:0] wvalid,
    input wire [NUM_PORTS-1:0] wready,
    input wire [NUM_PORTS-1:0] wlast,
    input wire [NUM_PORTS-1:0] bvalid,
    input wire [NUM_PORTS-1:0] bready
);

    localparam integer CNT_W = 16;

    // Interface states: {QREQn, QACCEPTn, QDENY}.
    localparam [2:0] Q_RUN = 3'b110;
    localparam [2:0] Q_REQUEST = 3'b010;
    localparam [2:0] Q_STOPPED = 3'b000;
    localparam [2:0] Q_EXIT = 3'b100;
    localparam [2:0] Q_DENIED = 3'b011;
    localparam [2:0] Q_CONTINUE = 3'b111;

    // One step of the handshake: the device's (REQUEST to STOPPED or DENIED, EXIT and CONTINUE
    // to RUN) or the controller's (RUN to REQUEST, STOPPED to EXIT, DENIED to CONTINUE); or a
    // device step followed by the controller's reaction within the same sample.
    function automatic legal_step(input [2:0] from, input [2:0] to);
        begin
            case (from)
                Q_RUN:      legal_step = (to == Q_REQUEST);
                Q_REQUEST:
                legal_step = (to == Q_STOPPED) || (to == Q_DENIED) || (to == Q_EXIT) ||
                    (to == Q_CONTINUE);
                Q_STOPPED:  legal_step = (to == Q_EXIT);
                Q_EXIT:     legal_step = (to == Q_RUN) || (to == Q_REQUEST);
                Q_DENIED:   legal_step = (to == Q_CONTINUE);
                Q_CONTINUE: legal_step = (to == Q_RUN) || (to == Q_REQUEST);
                default:    legal_step = 1'b0;
            endcase
        end
    endfunction


    initial begin
        if (RESET_LATENCY < 1 || RESET_LATENCY > 15) begin
            $error("fl_qch_chk: RESET_LATENCY must be 1 to 15");
            $finish;
        end
    end

    // Core clock edges, up to the latest, at which the reset pin was low (saturating). Checker
    // state that only the pin drives starts from its declaration value (simulation only).
    reg [3:0] pin_low_edges = 4'd0;
    // The reset rule has started (RESET_LATENCY edges of the pin low) and the device is still
    // in reset.
    reg       reset_reached = 1'b0;
    always @(posedge clk) begin
        pin_low_edges <= rst_n ? 4'd0 : (pin_low_edges == 4'hf) ? 4'hf : pin_low_edges + 4'd1;
        reset_reached <= rst && (reset_reached || (pin_low_edges >= RESET_LATENCY));
    end
    // The device reset as the integration guide defines it, in which QACCEPTn and QDENY are low.
    wire in_reset = (pin_low_edges >= RESET_LATENCY) || (reset_reached && rst);

    // QREQn low from reset on, not yet risen: the interface must stay in Q_STOPPED.
    reg [N-1:0] low_from_reset;
    always @(posedge clk) begin
        low_from_reset <= rst ? ~qreq_n : (low_from_reset & ~qreq_n);
    end

    // ---------------------------------------------------------------- outstanding work per port
    wire [NUM_PORTS-1:0] port_busy;

    genvar gp;
    generate
        for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_port
            wire             ar_hs = arvalid[gp] && arready[gp];
            wire             r_end = rvalid[gp] && rready[gp] && rlast[gp];
            wire             aw_hs = awvalid[gp] && awready[gp];
            wire             w_hs = wvalid[gp] && wready[gp];
            wire             b_hs = bvalid[gp] && bready[gp];
            reg  [CNT_W-1:0] rd_cnt;
            reg  [CNT_W-1:0] aw_cnt;
            reg  [CNT_W-1:0] wl_cnt;
            reg  [CNT_W-1:0] b_cnt;
            reg              w_open;
            always @(posedge aclk[gp]) begin
                if (!aresetn[gp]) begin
                    rd_cnt <= {CNT_W{1'b0}};
                    aw_cnt <= {CNT_W{1'b0}};
                    wl_cnt <= {CNT_W{1'b0}};
                    b_cnt  <= {CNT_W{1'b0}};
                    w_open <= 1'b0;
                end else begin
                    rd_cnt <= rd_cnt + {{CNT_W - 1{1'b0}}, ar_hs} - {{CNT_W - 1{1'b0}}, r_end};
                    aw_cnt <= aw_cnt + {{CNT_W - 1{1'b0}}, aw_hs};
                    wl_cnt <= wl_cnt + {{CNT_W - 1{1'b0}}, w_hs && wlast[gp]};
                    b_cnt  <= b_cnt + {{CNT_W - 1{1'b0}}, b_hs};
                    if (w_hs) begin
                        w_open <= !wlast[gp];
                    end
                end
            end
            assign port_busy[gp] = (rd_cnt != {CNT_W{1'b0}}) || (aw_cnt != b_cnt) ||
                (wl_cnt != b_cnt) || w_open;
        end
    endgenerate

    // ---------------------------------------------------------------- per channel
    wire [N-1:0] ch_busy;
    reg  [  7:0] busy_cycles[0:N-1];
    reg  [N-1:0] busy_long;

    genvar gc;
    generate
        for (gc = 0; gc < N; gc = gc + 1) begin : g_ch
            assign ch_busy[gc] = |(port_busy & PORT_MAP[gc*NUM_PORTS+:NUM_PORTS]);
            // Work outstanding at the pins for QACTIVE_LAG core cycles in a row: a transaction
            // taken at a port is in the core domain after its asynchronous FIFO (two
            // synchronizer stages, one read cycle; AXI4 port unit page, "Latency and
            // throughput"), and QACTIVE is a register; one cycle more for the phase between the
            // port clock and the core clock.
            always @(posedge clk) begin
                if (rst || !ch_busy[gc]) begin
                    busy_cycles[gc] <= 8'd0;
                end else if (busy_cycles[gc] != 8'hff) begin
                    busy_cycles[gc] <= busy_cycles[gc] + 8'd1;
                end
                busy_long[gc] <= !rst && ch_busy[gc] && (busy_cycles[gc] + 8'd1 >= QACTIVE_LAG);
            end

            // Properties index the port vectors directly: Verilator 5.052 evaluates $past,
            // $rose and $fell of nets declared inside a generate block incorrectly.
            s_state_legal :
            assert property (@(posedge clk) disable iff (rst) !(!qaccept_n[gc] && qdeny[gc]))
            else $error("fl_qch_chk: channel %0d QACCEPTn low and QDENY high (no state)", gc);
            s_state_seq :
            assert property (@(posedge clk) disable iff (rst)
                {qreq_n[gc], qaccept_n[gc], qdeny[gc]} !=
                {$past(qreq_n[gc]), $past(qaccept_n[gc]), $past(qdeny[gc])} |->
                legal_step({$past(qreq_n[gc]), $past(qaccept_n[gc]), $past(qdeny[gc])},
                           {qreq_n[gc], qaccept_n[gc], qdeny[gc]}))
            else $error("fl_qch_chk: channel %0d state %b to %b (QREQn, QACCEPTn, QDENY)",
                        gc, {$past(qreq_n[gc]), $past(qaccept_n[gc]), $past(qdeny[gc])},
                        {qreq_n[gc], qaccept_n[gc], qdeny[gc]});
            s_accept_fall :
            assert property (@(posedge clk) disable iff (rst) $fell(qaccept_n[gc]) |->
                $past(!qreq_n[gc]) && $past(!qdeny[gc]))
            else $error("fl_qch_chk: channel %0d QACCEPTn fell outside QREQn low, QDENY low",
                        gc);
            s_accept_rise :
            assert property (@(posedge clk) disable iff (rst) $rose(qaccept_n[gc]) |->
                $past(qreq_n[gc]) && $past(!qdeny[gc]))
            else $error("fl_qch_chk: channel %0d QACCEPTn rose outside QREQn high, QDENY low",
                        gc);
            s_deny_rise :
            assert property (@(posedge clk) disable iff (rst) $rose(qdeny[gc]) |->
                $past(!qreq_n[gc]) && $past(qaccept_n[gc]))
            else $error("fl_qch_chk: channel %0d QDENY rose outside QREQn low, QACCEPTn high",
                        gc);
            s_deny_fall :
            assert property (@(posedge clk) disable iff (rst) $fell(qdeny[gc]) |->
                $past(qreq_n[gc]) && $past(qaccept_n[gc]))
            else $error("fl_qch_chk: channel %0d QDENY fell outside QREQn high, QACCEPTn high",
                        gc);
            // Q_STOPPED is quiescence: every transaction taken at the pins has completed, and
            // none is taken until QREQn rises.
            s_stopped_idle :
            assert property (@(posedge clk) disable iff (rst)
                !qreq_n[gc] && !qaccept_n[gc] |-> !ch_busy[gc])
            else $error("fl_qch_chk: channel %0d in Q_STOPPED with transactions outstanding",
                        gc);
            s_active_busy :
            assert property (@(posedge clk) disable iff (rst) busy_long[gc] |-> qactive[gc])
            else $error("fl_qch_chk: channel %0d QACTIVE low, transactions outstanding %0d cycles",
                        gc, QACTIVE_LAG);

            // The controller's QREQn changes; the condition may hold before the change or in the
            // same sample (the device's answer and the reaction to it seen together).
            m_req_fall :
            assert property (@(posedge clk) disable iff (rst) $fell(qreq_n[gc]) |->
                $past(qaccept_n[gc]) && $past(!qdeny[gc]))
            else $error("fl_qch_chk: channel %0d QREQn fell outside QACCEPTn high, QDENY low",
                        gc);
            m_req_rise :
            assert property (@(posedge clk) disable iff (rst) $rose(qreq_n[gc]) |->
                ($past(qaccept_n[gc]) == $past(qdeny[gc])) || (qaccept_n[gc] == qdeny[gc]))
            else $error("fl_qch_chk: channel %0d QREQn rose outside Q_STOPPED or Q_DENIED", gc);

            // Device reset: QACCEPTn and QDENY low in reset (from RESET_LATENCY edges of the
            // pin low), so the interface leaves reset in Q_STOPPED when QREQn is low (Q_EXIT
            // when it is high).
            r_reset_low :
            assert property (@(posedge clk) disable iff (1'b0)
                in_reset |-> !qaccept_n[gc] && !qdeny[gc])
            else $error("fl_qch_chk: channel %0d QACCEPTn or QDENY high in reset (%0d %s)", gc,
                        RESET_LATENCY, "core clock edges after the reset pin fell");
            r_reset_exit :
            assert property (@(posedge clk) disable iff (1'b0)
                !rst && low_from_reset[gc] |-> !qaccept_n[gc] && !qdeny[gc])
            else $error("fl_qch_chk: channel %0d left Q_STOPPED after reset, QREQn still low",
                        gc);
        end
    endgenerate

endmodule
