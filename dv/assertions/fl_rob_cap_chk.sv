// fl_rob_cap_chk: bound checker of the read admission at the top level (fl_ddrc), from the
// arbiter's grant register, the ROB's line presentation and the read queue's releases, with
// counts of its own (not the admission unit's):
// - lines per requester k in the ROB or in k's line buffer (up at a_rd_valid of k, down at
//   rsp_line_done[k]): a read is granted to k only while k holds fewer lines than its cap
//   (cfg_rob_cap[8k +: 8], 0 counts as 1); the ROB lines alone (down at rsp_valid[k]) are at
//   most that count;
// - ROB lines held by all requesters: a read that is not urgent is granted only while more
//   than min(cfg_urgent_rob_rsv, ROB_DEPTH - 1) lines are free;
// - read-queue entries taken (up at a_rd_valid without DECERR, down at rd_issue_valid and at a
//   forward handshake): a read that is not urgent is granted only while more than
//   min(cfg_urgent_rdq_rsv, RDQ_DEPTH - 1) entries are free; the count is zero whenever the
//   read queue reports itself empty (the release events are the queue's own).
// The counts at a_rd_valid include the releases up to the grant cycle, one cycle more than
// the admission saw (two for a forward release, which the queue subsystem registers before the
// admission sees it), so each property holds with margin.
module fl_rob_cap_chk #(
    parameter integer NREQ      = 7,
    parameter integer ROB_DEPTH = 64,
    parameter integer RDQ_DEPTH = 32
) (
    input wire                    unit_clk,
    input wire                    rst,
    input wire [      NREQ*8-1:0] cfg_rob_cap,
    input wire [             7:0] cfg_urgent_rob_rsv,
    input wire [             7:0] cfg_urgent_rdq_rsv,
    input wire                    a_rd_valid,
    input wire [$clog2(NREQ)-1:0] a_rd_req,
    input wire                    a_rd_urgent,
    input wire                    a_rd_decerr,
    input wire [        NREQ-1:0] rsp_valid,
    input wire [        NREQ-1:0] rsp_line_done,
    input wire                    rd_issue_valid,
    input wire                    fwd_req_valid,
    input wire                    fwd_req_ready,
    input wire                    rdq_empty
);

    int held     [NREQ];
    int held_buf [NREQ];
    int rob_total;
    int rdq_used;
    int rob_rsv;
    int rdq_rsv;

    assign rob_rsv = (int'(cfg_urgent_rob_rsv) > ROB_DEPTH - 1) ? ROB_DEPTH - 1 :
        int'(cfg_urgent_rob_rsv);
    assign rdq_rsv = (int'(cfg_urgent_rdq_rsv) > RDQ_DEPTH - 1) ? RDQ_DEPTH - 1 :
        int'(cfg_urgent_rdq_rsv);

    function automatic int cap_of(input int k);
        int c;
        c = int'(cfg_rob_cap[k*8+:8]);
        return (c == 0) ? 1 : c;
    endfunction

    always_ff @(posedge unit_clk) begin
        if (rst) begin
            for (int k = 0; k < NREQ; k++) begin
                held[k]     <= 0;
                held_buf[k] <= 0;
            end
            rob_total <= 0;
            rdq_used  <= 0;
        end else begin
            for (int k = 0; k < NREQ; k++) begin
                held[k] <= held[k] + ((a_rd_valid && int'(a_rd_req) == k) ? 1 : 0) -
                    (rsp_valid[k] ? 1 : 0);
                held_buf[k] <= held_buf[k] + ((a_rd_valid && int'(a_rd_req) == k) ? 1 : 0) -
                    (rsp_line_done[k] ? 1 : 0);
            end
            rob_total <= rob_total + (a_rd_valid ? 1 : 0) - $countones(rsp_valid);
            rdq_used <= rdq_used + ((a_rd_valid && !a_rd_decerr) ? 1 : 0) -
                (rd_issue_valid ? 1 : 0) - ((fwd_req_valid && fwd_req_ready) ? 1 : 0);
        end
    end

    a_rob_cap :
    assert property (@(posedge unit_clk) disable iff (rst)
        a_rd_valid |-> held[a_rd_req] < cap_of(int'(a_rd_req)))
    else $error("fl_rob_cap_chk: read granted to requester %0d holding %0d ROB lines, cap %0d",
                a_rd_req, held[a_rd_req], cap_of(int'(a_rd_req)));

    a_line_cap :
    assert property (@(posedge unit_clk) disable iff (rst)
        a_rd_valid |-> held_buf[a_rd_req] < cap_of(int'(a_rd_req)))
    else $error("fl_rob_cap_chk: read granted to requester %0d holding %0d lines in the ROB %s",
                a_rd_req, held_buf[a_rd_req], "and its line buffer, above its cap");

    for (genvar gk = 0; gk < NREQ; gk++) begin : g_held
        a_line_order :
        assert property (@(posedge unit_clk) disable iff (rst)
            held_buf[gk] >= held[gk] && held[gk] >= 0)
        else $error("fl_rob_cap_chk: requester %0d: %0d lines in the ROB and its buffer, %0d %s",
                    gk, held_buf[gk], held[gk], "in the ROB");
    end

    a_rob_urgent_rsv :
    assert property (@(posedge unit_clk) disable iff (rst)
        (a_rd_valid && !a_rd_urgent) |-> (ROB_DEPTH - rob_total) > rob_rsv)
    else $error("fl_rob_cap_chk: non-urgent read granted with %0d ROB lines free, reserve %0d",
                ROB_DEPTH - rob_total, rob_rsv);

    a_rdq_urgent_rsv :
    assert property (@(posedge unit_clk) disable iff (rst)
        (a_rd_valid && !a_rd_urgent) |-> (RDQ_DEPTH - rdq_used) > rdq_rsv)
    else $error("fl_rob_cap_chk: non-urgent read granted with %0d read-queue entries free, %s%0d",
                RDQ_DEPTH - rdq_used, "reserve ", rdq_rsv);

    a_rdq_count :
    assert property (@(posedge unit_clk) disable iff (rst) rdq_empty |-> rdq_used == 0)
    else $error("fl_rob_cap_chk: read queue empty with %0d entries counted", rdq_used);

    a_rob_total :
    assert property (@(posedge unit_clk) disable iff (rst)
        rob_total >= 0 && rob_total <= ROB_DEPTH)
    else $error("fl_rob_cap_chk: %0d ROB lines counted", rob_total);

endmodule
