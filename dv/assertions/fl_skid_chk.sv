// fl_skid_chk: bound checker for fl_skid.
//
// Source rules (valid held, data stable while stalled) are checked as the user's
// obligations. The slice is checked against a reference queue: no drop,
// duplicate or reorder; at most two words held; m_valid equals (held != 0) and
// s_ready equals (held < 2), both registered; m_data stable while stalled.
module fl_skid_chk #(
    parameter integer WIDTH = 32
) (
    input wire             clk,
    input wire             rst,
    input wire             s_valid,
    input wire             s_ready,
    input wire [WIDTH-1:0] s_data,
    input wire             m_valid,
    input wire             m_ready,
    input wire [WIDTH-1:0] m_data
);

    localparam integer MODEL_AW = 3;
    localparam integer MODEL_DEPTH = 1 << MODEL_AW;

    logic [WIDTH-1:0] model_mem[MODEL_DEPTH];
    int unsigned      push_cnt;
    int unsigned      pop_cnt;
    int unsigned      held;
    logic [WIDTH-1:0] model_head;
    logic             push;
    logic             pop;

    assign push       = s_valid && s_ready;
    assign pop        = m_valid && m_ready;
    assign held       = push_cnt - pop_cnt;
    assign model_head = model_mem[pop_cnt[MODEL_AW-1:0]];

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

    a_s_valid_hold :
    assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> s_valid)
    else $error("fl_skid_chk: s_valid dropped before s_ready");
    a_s_data_stable :
    assert property (@(posedge clk) disable iff (rst) s_valid && !s_ready |=> $stable(s_data))
    else $error("fl_skid_chk: s_data changed while stalled");
    a_held_bound :
    assert property (@(posedge clk) disable iff (rst) held <= 2)
    else $error("fl_skid_chk: more than two words held");
    a_m_valid_held :
    assert property (@(posedge clk) disable iff (rst) m_valid == (held != 0))
    else $error("fl_skid_chk: m_valid does not match the held word count");
    a_s_ready_held :
    assert property (@(posedge clk) disable iff (rst) s_ready == (held < 2))
    else $error("fl_skid_chk: s_ready does not match the held word count");
    a_m_data_order :
    assert property (@(posedge clk) disable iff (rst) m_valid |-> m_data == model_head)
    else $error("fl_skid_chk: m_data is not the oldest pushed word");
    a_m_valid_hold :
    assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> m_valid)
    else $error("fl_skid_chk: m_valid dropped before m_ready");
    a_m_data_stable :
    assert property (@(posedge clk) disable iff (rst) m_valid && !m_ready |=> $stable(m_data))
    else $error("fl_skid_chk: m_data changed while stalled");

endmodule
