// fl_fifo_async_chk: bound checker for fl_fifo_async.
//
// Source rules (valid held, data stable while stalled) are the user's
// obligations. A reference queue written in s_clk and read in m_clk checks that
// no word is dropped, duplicated or reordered, that at most DEPTH words are
// stored, that m_valid never shows a word that was not pushed and shows a pushed
// word within SYNC_STAGES+1 m_clk cycles (sampling margin included), that s_empty
// is only reported when every pushed word was popped, and m_data stability.
// One-sided reset is not supported: each side counts its reset pulses and, when
// both sides are out of reset, the counts must match. A pulse counts once it has
// lasted MIN_RST_PULSE cycles: a reset synchronizer that starts from random state
// can show a high run shorter than its stage count before the real reset.
// Checker state with no reset input starts from declaration initial values
// (simulation only).
/* verilator lint_off PROCASSINIT */
module fl_fifo_async_chk #(
    parameter integer WIDTH       = 32,
    parameter integer DEPTH       = 8,
    parameter integer SYNC_STAGES = 2
) (
    input wire             s_clk,
    input wire             s_rst,
    input wire             s_valid,
    input wire             s_ready,
    input wire [WIDTH-1:0] s_data,
    input wire             s_empty,
    input wire             m_clk,
    input wire             m_rst,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data
);

    localparam integer MODEL_AW = $clog2(DEPTH) + 1;
    localparam integer MIN_RST_PULSE = 4;
    localparam integer MODEL_DEPTH = 1 << MODEL_AW;

    logic [WIDTH-1:0] model_mem[MODEL_DEPTH];
    int unsigned      push_cnt;
    int unsigned      pop_cnt;
    int unsigned      s_rst_pulses = 0;
    int unsigned      m_rst_pulses = 0;
    int unsigned      s_rst_run = 0;
    int unsigned      m_rst_run = 0;
    logic [WIDTH-1:0] model_head;
    logic             push;
    logic             pop;
    // push_cnt as seen by m_clk, delayed: push_hist[k] is k+1 m_clk edges old.
    int unsigned      push_hist[SYNC_STAGES+1];

    assign push       = s_valid && s_ready;
    assign pop        = m_valid && m_ready;
    assign model_head = model_mem[pop_cnt[MODEL_AW-1:0]];

    always_ff @(posedge s_clk) begin
        s_rst_run <= !s_rst ? 0 : (s_rst_run < MIN_RST_PULSE) ? s_rst_run + 1 : s_rst_run;
        if (s_rst && s_rst_run == MIN_RST_PULSE - 1) begin
            s_rst_pulses <= s_rst_pulses + 1;
        end
        if (s_rst) begin
            push_cnt <= 0;
        end else if (push) begin
            model_mem[push_cnt[MODEL_AW-1:0]] <= s_data;
            push_cnt <= push_cnt + 1;
        end
    end

    always_ff @(posedge m_clk) begin
        m_rst_run <= !m_rst ? 0 : (m_rst_run < MIN_RST_PULSE) ? m_rst_run + 1 : m_rst_run;
        if (m_rst && m_rst_run == MIN_RST_PULSE - 1) begin
            m_rst_pulses <= m_rst_pulses + 1;
        end
        if (m_rst) begin
            pop_cnt <= 0;
        end else if (pop) begin
            pop_cnt <= pop_cnt + 1;
        end
        push_hist[0] <= push_cnt;
        for (int k = 1; k <= SYNC_STAGES; k++) begin
            push_hist[k] <= push_hist[k-1];
        end
    end

    // Reset pairing
    a_s_reset_paired :
    assert property (@(posedge s_clk) (!s_rst && !m_rst) |-> s_rst_pulses == m_rst_pulses)
    else $error("fl_fifo_async_chk: one-sided reset (s_rst and m_rst not asserted together)");
    a_m_reset_paired :
    assert property (@(posedge m_clk) (!s_rst && !m_rst) |-> s_rst_pulses == m_rst_pulses)
    else $error("fl_fifo_async_chk: one-sided reset (s_rst and m_rst not asserted together)");

    // Source obligations
    a_s_valid_hold :
    assert property (@(posedge s_clk) disable iff (s_rst) s_valid && !s_ready |=> s_valid)
    else $error("fl_fifo_async_chk: s_valid dropped before s_ready");
    a_s_data_stable :
    assert property (@(posedge s_clk) disable iff (s_rst) s_valid && !s_ready |=> $stable(s_data))
    else $error("fl_fifo_async_chk: s_data changed while stalled");

    // FIFO behaviour (pop_cnt never exceeds push_cnt while both are out of reset)
    a_bound :
    assert property (@(posedge s_clk) disable iff (s_rst || m_rst)
        int'(push_cnt - pop_cnt) <= DEPTH)
    else $error("fl_fifo_async_chk: more than DEPTH words stored");
    a_s_empty :
    assert property (@(posedge s_clk) disable iff (s_rst || m_rst) s_empty |-> push_cnt == pop_cnt)
    else $error("fl_fifo_async_chk: s_empty with unread words");
    a_no_underflow :
    assert property (@(posedge m_clk) disable iff (s_rst || m_rst) m_valid |-> push_cnt != pop_cnt)
    else $error("fl_fifo_async_chk: m_valid with no word pushed");
    // A word pushed SYNC_STAGES+1 m_clk edges ago (one edge of margin) is visible.
    a_m_valid_latency :
    assert property (@(posedge m_clk) disable iff (s_rst || m_rst)
      (int'(push_hist[SYNC_STAGES] - pop_cnt) > 0) |-> m_valid)
    else $error("fl_fifo_async_chk: pushed word not visible at m_valid in time");
    a_m_data_order :
    assert property (@(posedge m_clk) disable iff (s_rst || m_rst) m_valid |-> m_data == model_head)
    else $error("fl_fifo_async_chk: m_data is not the oldest pushed word");
    a_m_valid_hold :
    assert property (@(posedge m_clk) disable iff (m_rst) m_valid && !m_ready |=> m_valid)
    else $error("fl_fifo_async_chk: m_valid dropped before m_ready");
    a_m_data_stable :
    assert property (@(posedge m_clk) disable iff (m_rst) m_valid && !m_ready |=> $stable(m_data))
    else $error("fl_fifo_async_chk: m_data changed while stalled");

endmodule
/* verilator lint_on PROCASSINIT */
