// fl_cdc_handshake_chk: bound checker for fl_cdc_handshake.
//
// Source rules (src_valid held until src_ready, src_data stable while stalled)
// are the user's obligations. The crossing is checked against a reference queue:
// every accepted word is presented once, in order, with its value; at most one
// word is in flight; dst_valid/dst_data hold until dst_ready. One-sided reset is
// not supported: each side counts its reset pulses and, when both sides are out
// of reset, the counts must match. A pulse counts once it has lasted MIN_RST_PULSE
// cycles: a reset synchronizer that starts from random state can show a high run
// shorter than its stage count before the real reset.
// Checker state with no reset input starts from declaration initial values
// (simulation only).
/* verilator lint_off PROCASSINIT */
module fl_cdc_handshake_chk #(
    parameter integer WIDTH       = 32,
    parameter integer SYNC_STAGES = 2
) (
    input wire             src_clk,
    input wire             src_rst,
    input wire             src_valid,
    input wire             src_ready,
    input wire [WIDTH-1:0] src_data,
    input wire             dst_clk,
    input wire             dst_rst,
    input wire             dst_valid,
    input wire             dst_ready,
    input wire [WIDTH-1:0] dst_data
);

    localparam integer MODEL_AW = 2;
    localparam integer MIN_RST_PULSE = 4;
    localparam integer MODEL_DEPTH = 1 << MODEL_AW;
    // An accepted word reaches dst_valid after SYNC_STAGES+1 dst_clk edges (request
    // synchronizer plus capture), plus one edge of sampling margin.
    localparam integer MAX_WAIT = SYNC_STAGES + 2;

    logic [WIDTH-1:0] model_mem[MODEL_DEPTH];
    int unsigned      push_cnt;
    int unsigned      pop_cnt;
    int unsigned      src_rst_pulses = 0;
    int unsigned      dst_rst_pulses = 0;
    int unsigned      src_rst_run = 0;
    int unsigned      dst_rst_run = 0;
    logic [WIDTH-1:0] model_head;
    logic             push;
    logic             pop;

    assign push       = src_valid && src_ready;
    assign pop        = dst_valid && dst_ready;
    assign model_head = model_mem[pop_cnt[MODEL_AW-1:0]];

    always_ff @(posedge src_clk) begin
        src_rst_run <= !src_rst ? 0 :
            (src_rst_run < MIN_RST_PULSE) ? src_rst_run + 1 : src_rst_run;
        if (src_rst && src_rst_run == MIN_RST_PULSE - 1) begin
            src_rst_pulses <= src_rst_pulses + 1;
        end
        if (src_rst) begin
            push_cnt <= 0;
        end else if (push) begin
            model_mem[push_cnt[MODEL_AW-1:0]] <= src_data;
            push_cnt <= push_cnt + 1;
        end
    end

    always_ff @(posedge dst_clk) begin
        dst_rst_run <= !dst_rst ? 0 :
            (dst_rst_run < MIN_RST_PULSE) ? dst_rst_run + 1 : dst_rst_run;
        if (dst_rst && dst_rst_run == MIN_RST_PULSE - 1) begin
            dst_rst_pulses <= dst_rst_pulses + 1;
        end
        if (dst_rst) begin
            pop_cnt <= 0;
        end else if (pop) begin
            pop_cnt <= pop_cnt + 1;
        end
    end

    // Reset pairing
    a_src_reset_paired :
    assert property (@(posedge src_clk) (!src_rst && !dst_rst) |-> src_rst_pulses == dst_rst_pulses)
    else $error("fl_cdc_handshake_chk: one-sided reset");
    a_dst_reset_paired :
    assert property (@(posedge dst_clk) (!src_rst && !dst_rst) |-> src_rst_pulses == dst_rst_pulses)
    else $error("fl_cdc_handshake_chk: one-sided reset");

    // Source obligations
    a_src_valid_hold :
    assert property (@(posedge src_clk) disable iff (src_rst) src_valid && !src_ready |=> src_valid)
    else $error("fl_cdc_handshake_chk: src_valid dropped before src_ready");
    a_src_data_stable :
    assert property (@(posedge src_clk) disable iff (src_rst) src_valid && !src_ready |=> $stable(
        src_data
    ))
    else $error("fl_cdc_handshake_chk: src_data changed while stalled");

    // Crossing behaviour
    a_one_in_flight :
    assert property (@(posedge src_clk) disable iff (src_rst || dst_rst) (push_cnt - pop_cnt) <= 1)
    else $error("fl_cdc_handshake_chk: more than one word in flight");
    a_src_ready_busy :
    assert property (@(posedge src_clk) disable iff (src_rst || dst_rst)
      (push_cnt != pop_cnt) |-> !src_ready)
    else $error("fl_cdc_handshake_chk: src_ready before the word was taken");
    a_dst_no_phantom :
    assert property (@(posedge dst_clk) disable iff (src_rst || dst_rst)
      dst_valid |-> push_cnt != pop_cnt)
    else $error("fl_cdc_handshake_chk: dst_valid with no word sent");
    a_dst_data :
    assert property (@(posedge dst_clk) disable iff (src_rst || dst_rst)
      dst_valid |-> dst_data == model_head)
    else $error("fl_cdc_handshake_chk: dst_data is not the accepted word");
    a_dst_valid_hold :
    assert property (@(posedge dst_clk) disable iff (dst_rst) dst_valid && !dst_ready |=> dst_valid)
    else $error("fl_cdc_handshake_chk: dst_valid dropped before dst_ready");
    a_dst_data_stable :
    assert property (@(posedge dst_clk) disable iff (dst_rst) dst_valid && !dst_ready |=> $stable(
        dst_data
    ))
    else $error("fl_cdc_handshake_chk: dst_data changed while stalled");
    // Liveness bound: an accepted word reaches dst_valid in time.
    a_dst_latency :
    assert property (@(posedge dst_clk) disable iff (src_rst || dst_rst)
      (push_cnt != pop_cnt) [* MAX_WAIT] |-> dst_valid)
    else $error("fl_cdc_handshake_chk: accepted word not presented in time");

endmodule
/* verilator lint_on PROCASSINIT */
