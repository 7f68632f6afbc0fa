// fl_skid_formal: formal harness for fl_skid (read with read_slang).
//
// The reference (fl_formal_fifo_ref) counts the words held and tracks two
// arbitrary words A and B, B pushed after A. When a tracked word is at the head
// and m_valid is high, m_data must equal it, so A and B leave in order and with
// their values, whether they pass through the output register alone or through
// the skid register. The held count bounds the slice at two words, and m_valid
// and s_ready must equal its decodes. While the output is stalled, m_valid stays
// high and m_data keeps its value. No assumption is made on the source or sink
// behaviour. The same properties are concurrent SVA in
// dv/assertions/fl_skid_chk.sv (reference-queue form).
module fl_skid_formal #(
    parameter integer WIDTH = 4
) (
    input wire             clk,
    input wire             rst,
    input wire             s_valid,
    input wire [WIDTH-1:0] s_data,
    input wire             m_ready,
    input wire             pick_a,
    input wire             pick_b,
    input wire [WIDTH-1:0] val_a,
    input wire [WIDTH-1:0] val_b
);

    localparam integer HELD_W = 2;
    localparam [HELD_W-1:0] HELD_ZERO = 2'd0;
    localparam [HELD_W-1:0] HELD_ONE = 2'd1;
    localparam [HELD_W-1:0] HELD_FULL = 2'd2;

    wire              s_ready;
    wire              m_valid;
    wire [ WIDTH-1:0] m_data;
    wire              push;
    wire              pop;
    wire [HELD_W-1:0] model_held;
    wire              a_in;
    wire              b_in;
    wire [HELD_W-1:0] a_ahead;
    wire [HELD_W-1:0] b_ahead;
    wire              a_head;
    wire              b_head;
    reg               past_valid = 1'b0;
    reg               stall_d;
    reg  [ WIDTH-1:0] m_data_d;

    assign push = s_valid && s_ready;
    assign pop  = m_valid && m_ready;

    fl_skid #(
        .WIDTH(WIDTH)
    ) u_dut (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data)
    );

    fl_formal_fifo_ref #(
        .WIDTH  (WIDTH),
        .LEVEL_W(HELD_W)
    ) u_ref (
        .clk    (clk),
        .rst    (rst),
        .push   (push),
        .pop    (pop),
        .s_data (s_data),
        .pick_a (pick_a),
        .pick_b (pick_b),
        .val_a  (val_a),
        .val_b  (val_b),
        .level  (model_held),
        .a_in   (a_in),
        .b_in   (b_in),
        .a_ahead(a_ahead),
        .b_ahead(b_ahead),
        .a_head (a_head),
        .b_head (b_head)
    );

    always @(posedge clk) begin
        past_valid <= 1'b1;
        stall_d    <= !rst && m_valid && !m_ready;
        m_data_d   <= m_data;
    end

    // Environment
    always @* begin
        if (!past_valid) begin
            m_reset : assume (rst);
        end
    end

    // Properties (checked out of reset)
    always @* begin
        if (past_valid && !rst) begin
            a_held_bound : assert (model_held <= HELD_FULL);
            a_m_valid_held : assert (m_valid == (model_held != HELD_ZERO));
            a_s_ready_held : assert (s_ready == (model_held != HELD_FULL));
            a_word_a : assert (!(a_head && m_valid) || (m_data == val_a));
            a_word_b : assert (!(b_head && m_valid) || (m_data == val_b));
            a_m_valid_hold : assert (!stall_d || m_valid);
            a_m_data_stable : assert (!stall_d || (m_data == m_data_d));
        end
    end

    // Reachability: both words held at once (B in the skid register), and B at the head.
    always @* begin
        if (past_valid && !rst) begin
            c_both_held : cover (a_in && b_in && (b_ahead == HELD_ONE));
            c_b_at_head : cover (b_head && !a_in && m_valid);
            c_full : cover (model_held == HELD_FULL);
        end
    end

endmodule
