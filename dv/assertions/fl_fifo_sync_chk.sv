// fl_fifo_sync_chk: bound checker for fl_fifo_sync.
//
// Source-side rules (valid held until ready, data stable while stalled) are the
// user's obligations and are checked as assertions. The FIFO itself is checked
// against a reference queue kept here: it never drops, duplicates or reorders a
// word, level equals pushes minus pops, m_valid equals (level != 0), s_ready is
// high whenever the FIFO is not full, and m_data is stable while stalled.
module fl_fifo_sync_chk #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 4
) (
    input wire                         clk,
    input wire                         rst,
    input wire                         s_valid,
    input wire                         s_ready,
    input wire [            WIDTH-1:0] s_data,
    input wire                         m_valid,
    input wire                         m_ready,
    input wire [            WIDTH-1:0] m_data,
    input wire [$clog2(DEPTH+1) - 1:0] level
);

    // Reference queue: a ring larger than DEPTH, indexed by free-running counters.
    localparam integer MODEL_AW = $clog2(DEPTH + 1) + 1;
    localparam integer MODEL_DEPTH = 1 << MODEL_AW;

    logic [WIDTH-1:0] model_mem[MODEL_DEPTH];
    int unsigned      push_cnt;
    int unsigned      pop_cnt;
    int unsigned      model_level;
    logic [WIDTH-1:0] model_head;
    logic             push;
    logic             pop;

    assign push        = s_valid && s_ready;
    assign pop         = m_valid && m_ready;
    assign model_level = push_cnt - pop_cnt;
    assign model_head  = model_mem[pop_cnt[MODEL_AW-1:0]];

    always_ff @(posedge clk) begin
        if (rst) begin
            push_cnt <= 0;
            pop_cnt  <= 0;
        end else begin
            if (push) begin
                model_mem[push_cnt[MODEL_AW-1:0]] <= s_data;
                push_cnt <= push_cnt + 1;
            end
            if (pop) begin
                pop_cnt <= pop_cnt + 1;
            end
        end
    end

    // Source obligations
    a_s_valid_hold :
    assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> s_valid)
    else $error("fl_fifo_sync_chk: s_valid dropped before s_ready");
    a_s_data_stable :
    assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> $stable(s_data))
    else $error("fl_fifo_sync_chk: s_data changed while stalled");

    // FIFO behaviour
    a_level_count :
    assert property (@(posedge clk) disable iff (rst) int'(level) == int'(model_level))
    else $error("fl_fifo_sync_chk: level %0d, pushes - pops %0d", level, model_level);
    a_level_bound :
    assert property (@(posedge clk) disable iff (rst) int'(model_level) <= DEPTH)
    else $error("fl_fifo_sync_chk: more than DEPTH words stored");
    a_m_valid_level :
    assert property (@(posedge clk) disable iff (rst) m_valid == (model_level != 0))
    else $error("fl_fifo_sync_chk: m_valid does not match the stored word count");
    a_s_ready_not_full :
    assert property (@(posedge clk) disable iff (rst) (int'(model_level) < DEPTH) |-> s_ready)
    else $error("fl_fifo_sync_chk: s_ready low while not full");
    a_m_data_order :
    assert property (@(posedge clk) disable iff (rst) m_valid |-> m_data == model_head)
    else $error("fl_fifo_sync_chk: m_data is not the oldest pushed word");
    a_m_valid_hold :
    assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid)
    else $error("fl_fifo_sync_chk: m_valid dropped before m_ready");
    a_m_data_stable :
    assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> $stable(m_data))
    else $error("fl_fifo_sync_chk: m_data changed while stalled");

endmodule
