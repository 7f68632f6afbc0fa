// fl_wbuf_data_chk: bound checker of the bank arbitration of the write data buffer's RAM
// (fl_wbuf_data; write data buffer unit page, "Data path and hazards"), on its per-bank
// selects:
// - structural hazard: each single-ported bank does at most one access per cycle (drain read,
//   forward read, read-modify-write read or pool write); a forward of the line being drained
//   shares the drain's read (same row of the same bank), so a drain and a forward of one line
//   in one cycle are one access;
// - read-after-write hazard: a pool write of line L never happens in a cycle with a drain
//   request or an accepted forward of L (the read's bypass uses L's entry in the next cycle).
/* verilator lint_off PROCASSINIT */
module fl_wbuf_data_chk #(
    parameter integer WB_LINES = 32
) (
    input wire                        clk,
    input wire                        rst,
    input wire [                 1:0] drain_sel,
    input wire [                 1:0] fwd_sel,
    input wire                        rmw_go0,
    input wire                        rmw_go1,
    input wire                        wr_go0,
    input wire                        wr_go1,
    input wire [$clog2(WB_LINES)-1:0] wr_line0,
    input wire [$clog2(WB_LINES)-1:0] wr_line1,
    input wire                        drain_req_valid,
    input wire [$clog2(WB_LINES)-1:0] drain_req_line,
    input wire                        fwd_go,
    input wire [$clog2(WB_LINES)-1:0] fwd_req_line
);

    // Checked from the first reset on: the state before it is arbitrary (a unit testbench may
    // start without reset); rst_seen starts from its declaration value (simulation only).
    logic rst_seen = 1'b0;
    always @(posedge clk) rst_seen <= rst_seen || rst;
    wire  chk_off = rst || !rst_seen;

    // A forward that reads the drain's line in the drain's bank shares the drain's read.
    wire       fwd_shared = drain_req_valid && fwd_go && (fwd_req_line == drain_req_line);
    wire       fwd0 = fwd_sel[0] && !(drain_sel[0] && fwd_shared);
    wire       fwd1 = fwd_sel[1] && !(drain_sel[1] && fwd_shared);
    wire [3:0] acc0 = {drain_sel[0], fwd0, rmw_go0, wr_go0};
    wire [3:0] acc1 = {drain_sel[1], fwd1, rmw_go1, wr_go1};

    a_bank0_one :
    assert property (@(posedge clk) disable iff (chk_off) $onehot0(acc0))
    else $error("fl_wbuf_data_chk: bank 0 accesses %b (drain, forward, rmw, write) in a cycle",
                acc0);
    a_bank1_one :
    assert property (@(posedge clk) disable iff (chk_off) $onehot0(acc1))
    else $error("fl_wbuf_data_chk: bank 1 accesses %b (drain, forward, rmw, write) in a cycle",
                acc1);

    a_raw_write0 :
    assert property (@(posedge clk) disable iff (chk_off)
        wr_go0 |-> !(drain_req_valid && wr_line0 == drain_req_line) &&
        !(fwd_go && wr_line0 == fwd_req_line))
    else $error("fl_wbuf_data_chk: pool write of line %0d under its drain or forward read",
                wr_line0);
    a_raw_write1 :
    assert property (@(posedge clk) disable iff (chk_off)
        wr_go1 |-> !(drain_req_valid && wr_line1 == drain_req_line) &&
        !(fwd_go && wr_line1 == fwd_req_line))
    else $error("fl_wbuf_data_chk: pool write of line %0d under its drain or forward read",
                wr_line1);

endmodule
/* verilator lint_on PROCASSINIT */
