// fl_sync_pulse_chk: bound checker for fl_sync_pulse.
//
// Usage: consecutive src_pulse at least MIN_SRC_SPACING src_clk cycles apart
// (a_src_spacing) and with at least MIN_DST_EDGES dst_clk edges between them
// (a_dst_spacing, the real limit for slow destinations). Behaviour: every
// dst_pulse matches an earlier src_pulse (no extra pulse) and every src_pulse has
// produced its dst_pulse within SYNC_STAGES+2 dst_clk edges (no lost pulse).
// One-sided reset is flagged by comparing reset pulse counts; a pulse counts once
// it has lasted MIN_RST_PULSE cycles (a reset synchronizer that starts from random
// state can show a high run shorter than its stage count before the real reset).
// Checker state with no reset input starts from declaration initial values
// (simulation only).
/* verilator lint_off PROCASSINIT */
module fl_sync_pulse_chk #(
    parameter integer SYNC_STAGES = 2
) (
    input wire src_clk,
    input wire src_rst,
    input wire src_pulse,
    input wire dst_clk,
    input wire dst_rst,
    input wire dst_pulse
);

    localparam integer MIN_SRC_SPACING = 4;
    localparam integer MIN_RST_PULSE = 4;
    localparam integer MIN_DST_EDGES = 2;
    localparam integer HIST = SYNC_STAGES + 2;

    int unsigned src_cnt;
    int unsigned dst_cnt;
    int unsigned dst_edges = 0;
    int unsigned last_pulse_edge;
    logic        seen_pulse;
    int unsigned src_hist[HIST];
    int unsigned src_rst_pulses = 0;
    int unsigned dst_rst_pulses = 0;
    int unsigned src_rst_run = 0;
    int unsigned dst_rst_run = 0;

    always_ff @(posedge src_clk) begin
        src_rst_run <= !src_rst ? 0 :
            (src_rst_run < MIN_RST_PULSE) ? src_rst_run + 1 : src_rst_run;
        if (src_rst && src_rst_run == MIN_RST_PULSE - 1) begin
            src_rst_pulses <= src_rst_pulses + 1;
        end
        if (src_rst) begin
            src_cnt    <= 0;
            seen_pulse <= 1'b0;
        end else if (src_pulse) begin
            src_cnt         <= src_cnt + 1;
            seen_pulse      <= 1'b1;
            last_pulse_edge <= dst_edges;
        end
    end

    always_ff @(posedge dst_clk) begin
        dst_rst_run <= !dst_rst ? 0 :
            (dst_rst_run < MIN_RST_PULSE) ? dst_rst_run + 1 : dst_rst_run;
        dst_edges <= dst_edges + 1;
        if (dst_rst && dst_rst_run == MIN_RST_PULSE - 1) begin
            dst_rst_pulses <= dst_rst_pulses + 1;
        end
        if (dst_rst) begin
            dst_cnt <= 0;
        end else if (dst_pulse) begin
            dst_cnt <= dst_cnt + 1;
        end
        for (int k = 0; k < HIST; k++) begin
            src_hist[k] <= dst_rst ? 0 : ((k == 0) ? src_cnt : src_hist[k-1]);
        end
    end

    a_src_reset_paired :
    assert property (@(posedge src_clk) (!src_rst && !dst_rst) |-> src_rst_pulses == dst_rst_pulses)
    else $error("fl_sync_pulse_chk: one-sided reset");
    a_dst_reset_paired :
    assert property (@(posedge dst_clk) (!src_rst && !dst_rst) |-> src_rst_pulses == dst_rst_pulses)
    else $error("fl_sync_pulse_chk: one-sided reset");

    a_src_spacing :
    assert property (@(posedge src_clk) disable iff (src_rst)
      src_pulse |=> !src_pulse [* (MIN_SRC_SPACING - 1)])
    else $error("fl_sync_pulse_chk: src_pulse closer than %0d src_clk cycles", MIN_SRC_SPACING);
    a_dst_spacing :
    assert property (@(posedge src_clk) disable iff (src_rst)
      src_pulse && seen_pulse |-> int'(dst_edges - last_pulse_edge) >= MIN_DST_EDGES)
    else $error("fl_sync_pulse_chk: src_pulse closer than %0d dst_clk edges", MIN_DST_EDGES);

    a_no_extra_pulse :
    assert property (@(posedge dst_clk) disable iff (src_rst || dst_rst)
      dst_pulse |-> dst_cnt < src_cnt)
    else $error("fl_sync_pulse_chk: dst_pulse without a src_pulse");
    a_no_lost_pulse :
    assert property (@(posedge dst_clk) disable iff (src_rst || dst_rst)
      int'(src_hist[HIST-1] - dst_cnt) <= 0)
    else $error("fl_sync_pulse_chk: src_pulse not delivered within %0d dst_clk edges", HIST);

endmodule
/* verilator lint_on PROCASSINIT */
