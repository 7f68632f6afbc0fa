// fl_power_drain_chk: bound checker of the controller quiesce's drain in fl_power (power
// manager unit page, "Q-channel": the controller's channel stops every port, waits until every
// queue, the write buffer, the ROB, the scheduler, the DFI datapath and the scrubber are idle,
// then puts every rank into self-refresh; the statement of work: the controller denies quiesce
// while work is outstanding). Ports by the names of fl_power's ports and registers.
// - a_sr_after_drain: the quiesce's self-refresh request rises only after a cycle in which
//   every port was stopped and idle and every queue, the write buffer, the ROB, the scheduler,
//   the DFI datapath and the scrubber were idle;
// - a_accept_drained: QACCEPTn falls only after such a cycle;
// - a_hold_quiesced: maint_hold (no new scrub work) is high while QACCEPTn is low.
module fl_power_drain_chk #(
    parameter integer NUM_PORTS = 6
) (
    input wire                 clk,
    input wire                 rst,
    input wire                 qaccept_n,
    input wire [NUM_PORTS-1:0] port_stop,
    input wire [NUM_PORTS-1:0] port_idle,
    input wire                 rdq_empty,
    input wire                 wrq_empty,
    input wire                 wb_idle,
    input wire                 rob_empty,
    input wire                 sched_idle,
    input wire                 dp_idle,
    input wire                 scrub_busy,
    input wire                 ctrl_sr_req_reg,
    input wire                 maint_hold
);

    wire drained = (&(port_stop & port_idle)) && rdq_empty && wrq_empty && wb_idle &&
        rob_empty && sched_idle && dp_idle && !scrub_busy;

    // Idle terms as a number for the messages: bit 5 wrq_empty, 4 wb_idle, 3 rdq_empty,
    // 2 rob_empty, 1 sched_idle, 0 dp_idle.
    wire [5:0] terms = {wrq_empty, wb_idle, rdq_empty, rob_empty, sched_idle, dp_idle};

    a_sr_after_drain :
    assert property (@(posedge clk) disable iff (rst) !$past(rst) && $rose(ctrl_sr_req_reg)
        |-> $past(drained))
    else $error("fl_power_drain_chk: quiesce self-refresh requested before the drain (%b)",
                $past(terms));
    a_accept_drained :
    assert property (@(posedge clk) disable iff (rst) !$past(rst) && $fell(qaccept_n)
        |-> $past(drained))
    else $error("fl_power_drain_chk: QACCEPTn fell with work outstanding (%b)", $past(terms));
    a_hold_quiesced :
    assert property (@(posedge clk) disable iff (rst) !qaccept_n |-> maint_hold)
    else $error("fl_power_drain_chk: QACCEPTn low without maint_hold");

endmodule
