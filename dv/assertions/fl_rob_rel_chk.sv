// fl_rob_rel_chk: bound checker of the release of fl_rob (read reorder buffer).
//
// Every entry release (rel_oh) comes with a pick and a presented line in the next cycle: no
// line leaves without rsp_valid, and rsp_valid has no release behind it; at most one entry is
// released per cycle; a stored line released for requester k is the oldest releasable line of
// k by allocation order (from the grant order seen on a_rd_valid, kept here as an allocation
// sequence number per entry, independent of the design's age matrix).
// Forward FIFO (doc/units/dfi.rst, "Line storage"): the write buffer's fwd_valid has no
// back-pressure, so a forward that finds the FIFO unable to take it (fwd_ready low) is a line
// lost; the credit must have kept room for every forward accepted and not yet delivered. The
// FIFO's high-water mark (fwd_level_max) is kept for tests that load it.
module fl_rob_rel_chk #(
    parameter integer DEPTH     = 64,
    parameter integer NREQ      = 7,
    parameter integer FWD_LVL_W = 3
) (
    input wire                          clk,
    input wire                          rst,
    input wire                          a_rd_valid,
    input wire [     $clog2(DEPTH)-1:0] a_rd_rob_idx,
    input wire [              NREQ-1:0] rsp_valid,
    input wire                          fwd_valid,
    input wire [     $clog2(DEPTH)-1:0] fwd_rob_idx,
    // internal signals of the bound instance
    input wire [             DEPTH-1:0] rel_oh,
    input wire                          pick_valid,
    input wire                          pick_store,
    input wire [             DEPTH-1:0] pick_oh,
    input wire [             DEPTH-1:0] ent_rel_ok,
    input wire [DEPTH*$clog2(NREQ)-1:0] req_reg,
    input wire                          fwd_ready,
    input wire [         FWD_LVL_W-1:0] fwd_level
);

    localparam integer REQ_W = $clog2(NREQ);

    longint seq    [DEPTH];
    longint seq_cnt;
    logic   older_ok;

    always_ff @(posedge clk) begin
        if (rst) begin
            seq_cnt <= 0;
            for (int e = 0; e < DEPTH; e++) begin
                seq[e] <= 0;
            end
        end else if (a_rd_valid) begin
            seq[a_rd_rob_idx] <= seq_cnt;
            seq_cnt           <= seq_cnt + 1;
        end
    end

    // Forward FIFO high-water mark (public in the testbench build settings).
    int     fwd_level_max;

    always_ff @(posedge clk) begin
        if (rst) begin
            fwd_level_max <= 0;
        end else if (int'(fwd_level) > fwd_level_max) begin
            fwd_level_max <= int'(fwd_level);
        end
    end

    // The picked stored entry has no older releasable entry of its requester.
    always_comb begin
        older_ok = 1'b1;
        for (int i = 0; i < DEPTH; i++) begin
            if (pick_store && pick_oh[i]) begin
                for (int j = 0; j < DEPTH; j++) begin
                    if (j != i && ent_rel_ok[j] && seq[j] < seq[i] &&
                        req_reg[j*REQ_W+:REQ_W] == req_reg[i*REQ_W+:REQ_W]) begin
                        older_ok = 1'b0;
                    end
                end
            end
        end
    end

    a_rel_with_pick :
    assert property (@(posedge clk) disable iff (rst) (rel_oh != '0) |-> pick_valid)
    else $error("fl_rob_rel_chk: entry released without a pick (line lost)");
    a_rel_onehot :
    assert property (@(posedge clk) disable iff (rst) $onehot0(rel_oh))
    else $error("fl_rob_rel_chk: more than one entry released in a cycle");
    a_pick_presents :
    assert property (@(posedge clk) disable iff (rst) pick_valid |=> $onehot(rsp_valid))
    else $error("fl_rob_rel_chk: a pick without a presented line");
    a_no_extra_rsp :
    assert property (@(posedge clk) disable iff (rst) !pick_valid |=> rsp_valid == '0)
    else $error("fl_rob_rel_chk: rsp_valid without a pick");
    a_age_order :
    assert property (@(posedge clk) disable iff (rst) older_ok)
    else $error("fl_rob_rel_chk: stored line released while an older line of its requester %s",
                "was releasable");
    a_fwd_no_overrun :
    assert property (@(posedge clk) disable iff (rst) fwd_valid |-> fwd_ready)
    else $error("fl_rob_rel_chk: forward for entry %0d arrived at a full forward FIFO (overrun)",
                fwd_rob_idx);

endmodule
