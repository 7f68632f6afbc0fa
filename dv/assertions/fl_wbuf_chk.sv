// fl_wbuf_chk: bound checker of the write data buffer (fl_wbuf), from its interfaces and its
// line-free vector (write data buffer unit page), with a shadow of its own of the lines taken
// (at wao_valid, into wao_line; given back by line_free):
// - allocation only into a free line; line_free, drains and accepted forwards only of taken
//   lines;
// - forward request (valid/ready as in AXI): fwd_req_ready only with fwd_credit; a forward
//   accepted in cycle a answers in a + 2 (fwd_valid with its ROB index), and fwd_valid comes
//   only so;
// - a drain request in c answers in c + 2 (drain_rsp_valid; a drain never waits);
// - no WR (drain request) of a line in the cycle after wb_need_fill of that line was high.
/* verilator lint_off PROCASSINIT */
module fl_wbuf_chk #(
    parameter integer WB_LINES = 32,
    parameter integer ROB_W    = 6
) (
    input wire                        clk,
    input wire                        rst,
    input wire                        wao_valid,
    input wire [$clog2(WB_LINES)-1:0] wao_line,
    input wire [        WB_LINES-1:0] line_free,
    input wire [        WB_LINES-1:0] wb_need_fill,
    input wire                        drain_req_valid,
    input wire [$clog2(WB_LINES)-1:0] drain_req_line,
    input wire                        drain_rsp_valid,
    input wire                        fwd_req_valid,
    input wire                        fwd_req_ready,
    input wire [$clog2(WB_LINES)-1:0] fwd_req_line,
    input wire [           ROB_W-1:0] fwd_req_rob_idx,
    input wire                        fwd_credit,
    input wire                        fwd_valid,
    input wire [           ROB_W-1:0] fwd_rob_idx
);

    // Checked from the first reset on: the state before it is arbitrary (a unit testbench may
    // start without reset); rst_seen starts from its declaration value (simulation only).
    logic rst_seen = 1'b0;
    always @(posedge clk) rst_seen <= rst_seen || rst;
    wire  chk_off = rst || !rst_seen;

    reg  [WB_LINES-1:0] taken;
    reg  [WB_LINES-1:0] need_prev;
    reg  [         1:0] drain_pipe;
    reg  [         1:0] fwd_pipe;
    reg  [ROB_W-1:0]    fwd_rob_p1;
    reg  [ROB_W-1:0]    fwd_rob_p2;

    wire                fwd_take = fwd_req_valid && fwd_req_ready;
    wire [WB_LINES-1:0] wao_vec = wao_valid ? ({{WB_LINES - 1{1'b0}}, 1'b1} << wao_line) : '0;
    wire [WB_LINES-1:0] taken_now = taken | wao_vec;

    always @(posedge clk) begin
        if (rst) begin
            taken      <= '0;
            drain_pipe <= '0;
            fwd_pipe   <= '0;
        end else begin
            taken      <= taken_now & ~line_free;
            drain_pipe <= {drain_pipe[0], drain_req_valid};
            fwd_pipe   <= {fwd_pipe[0], fwd_take};
        end
        fwd_rob_p1 <= fwd_req_rob_idx;
        fwd_rob_p2 <= fwd_rob_p1;
        need_prev  <= wb_need_fill;
    end

    a_alloc_free :
    assert property (@(posedge clk) disable iff (chk_off) wao_valid |-> !taken[wao_line])
    else $error("fl_wbuf_chk: allocation into line %0d, which is taken", wao_line);

    a_free_taken :
    assert property (@(posedge clk) disable iff (chk_off) (line_free & ~taken_now) == '0)
    else $error("fl_wbuf_chk: line_free %b of lines not taken", line_free & ~taken_now);

    a_drain_taken :
    assert property (@(posedge clk) disable iff (chk_off) drain_req_valid |-> taken[drain_req_line])
    else $error("fl_wbuf_chk: drain of line %0d, which is not taken", drain_req_line);

    a_fwd_taken :
    assert property (@(posedge clk) disable iff (chk_off) fwd_take |-> taken[fwd_req_line])
    else $error("fl_wbuf_chk: forward from line %0d, which is not taken", fwd_req_line);

    a_fwd_credit :
    assert property (@(posedge clk) disable iff (chk_off) fwd_req_ready |-> fwd_credit)
    else $error("fl_wbuf_chk: fwd_req_ready without fwd_credit");

    a_fwd_latency :
    assert property (@(posedge clk) disable iff (chk_off)
        fwd_valid == fwd_pipe[1] && (!fwd_valid || fwd_rob_idx == fwd_rob_p2))
    else $error("fl_wbuf_chk: forward answer not two cycles after its acceptance");

    a_drain_latency :
    assert property (@(posedge clk) disable iff (chk_off) drain_rsp_valid == drain_pipe[1])
    else $error("fl_wbuf_chk: drain answer not two cycles after its request");

    a_wr_not_fill :
    assert property (@(posedge clk) disable iff (chk_off)
        drain_req_valid |-> !need_prev[drain_req_line])
    else $error("fl_wbuf_chk: WR of line %0d in the cycle after its wb_need_fill",
                drain_req_line);

endmodule
/* verilator lint_on PROCASSINIT */
