// fl_qch_chk: AMBA Q-channel checker for N device-side channels, on the clock of the device's
// registers (the core clock of fl_ddrc).
//
// qreq_n is the request as the device sees it (after its synchronizer): the four-phase rules
// are checked on what the device can observe. Per channel:
// Device obligations (labels s_*): QACCEPTn falls only while QREQn is low; QDENY rises only
// while QREQn is low and QACCEPTn high; QACCEPTn and QDENY are never both active; QACCEPTn
// rises only after QREQn rose; QDENY falls only after QREQn rose; no accept while work is
// outstanding: while QACCEPTn is low and QREQn still low (the stopped state, from the accept
// on) idle must be high.
// Controller obligations (labels m_*; a failure is a testbench bug): QREQn falls only while
// QACCEPTn is high and QDENY low; QREQn rises only while QACCEPTn is low or QDENY high.
// QACTIVE is not checked.
module fl_qch_chk #(
    parameter integer N = 1
) (
    input wire         clk,
    input wire         rst,
    input wire [N-1:0] qreq_n,
    input wire [N-1:0] qaccept_n,
    input wire [N-1:0] qdeny,
    input wire [N-1:0] qactive,
    input wire [N-1:0] idle     // the channel has no outstanding work
);

    genvar gc;
    generate
        for (gc = 0; gc < N; gc = gc + 1) begin : g_ch
            // Properties index the port vectors directly: Verilator 5.052 evaluates $past,
            // $rose and $fell of nets declared inside a generate block incorrectly.
            s_accept_fall :
            assert property (@(posedge clk) disable iff (rst) $fell(qaccept_n[gc]) |->
                $past(!qreq_n[gc]) && !qreq_n[gc])
            else $error("fl_qch_chk: channel %0d QACCEPTn fell while QREQn was high", gc);
            s_deny_rise :
            assert property (@(posedge clk) disable iff (rst) $rose(qdeny[gc]) |->
                $past(!qreq_n[gc]) && $past(qaccept_n[gc]))
            else $error("fl_qch_chk: channel %0d QDENY rose outside QREQn low, QACCEPTn high",
                        gc);
            s_accept_deny_excl :
            assert property (@(posedge clk) disable iff (rst) !(!qaccept_n[gc] && qdeny[gc]))
            else $error("fl_qch_chk: channel %0d QACCEPTn and QDENY both active", gc);
            s_accept_rise :
            assert property (@(posedge clk) disable iff (rst) $rose(qaccept_n[gc]) |->
                $past(qreq_n[gc]))
            else $error("fl_qch_chk: channel %0d QACCEPTn rose before QREQn rose", gc);
            s_deny_fall :
            assert property (@(posedge clk) disable iff (rst) $fell(qdeny[gc]) |->
                $past(qreq_n[gc]))
            else $error("fl_qch_chk: channel %0d QDENY fell before QREQn rose", gc);
            s_accept_idle :
            assert property (@(posedge clk) disable iff (rst) !qaccept_n[gc] && !qreq_n[gc] |->
                idle[gc])
            else $error("fl_qch_chk: channel %0d accepted (stopped) with work outstanding",
                        gc);

            m_req_fall :
            assert property (@(posedge clk) disable iff (rst) $fell(qreq_n[gc]) |->
                $past(qaccept_n[gc]) && $past(!qdeny[gc]))
            else $error("fl_qch_chk: channel %0d QREQn fell outside QACCEPTn high, QDENY low",
                        gc);
            m_req_rise :
            assert property (@(posedge clk) disable iff (rst) $rose(qreq_n[gc]) |->
                $past(!qaccept_n[gc]) || $past(qdeny[gc]))
            else $error("fl_qch_chk: channel %0d QREQn rose before QACCEPTn low or QDENY high",
                        gc);
        end
    endgenerate

endmodule
