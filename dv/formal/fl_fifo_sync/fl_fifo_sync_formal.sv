// fl_fifo_sync_formal: formal harness for fl_fifo_sync (read with read_slang).
//
// The reference (fl_formal_fifo_ref) counts the words stored and tracks two
// arbitrary words A and B, B pushed after A (val_a and val_b are free inputs
// that the reference assumes constant). When a
// tracked word is at the head and m_valid is high, m_data must equal it, so A
// and B leave in order and with their values. The level is checked against the
// reference's push/pop count. No assumption is made on the source or sink
// behaviour. The same properties are concurrent SVA in
// dv/assertions/fl_fifo_sync_chk.sv (reference-queue form).
module fl_fifo_sync_formal #(
    parameter integer WIDTH  = 4,
    parameter integer DEPTH  = 3,
    parameter integer CTRL_W = 0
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

    localparam integer LEVEL_W = $clog2(DEPTH + 1);
    localparam [LEVEL_W-1:0] LEVEL_ZERO = {LEVEL_W{1'b0}};
    localparam integer DEPTH_I = DEPTH;
    localparam [LEVEL_W-1:0] LEVEL_FULL = DEPTH_I[LEVEL_W-1:0];

    wire               s_ready;
    wire               m_valid;
    wire [  WIDTH-1:0] m_data;
    wire [LEVEL_W-1:0] level;

    fl_fifo_sync #(
        .WIDTH (WIDTH),
        .DEPTH (DEPTH),
        .CTRL_W(CTRL_W)
    ) u_dut (
        .clk    (clk),
        .rst    (rst),
        .s_valid(s_valid),
        .s_ready(s_ready),
        .s_data (s_data),
        .m_valid(m_valid),
        .m_ready(m_ready),
        .m_data (m_data),
        .level  (level)
    );

    wire               push;
    wire               pop;
    wire [LEVEL_W-1:0] model_level;
    wire               a_in;
    wire               b_in;
    wire [LEVEL_W-1:0] a_ahead;
    wire [LEVEL_W-1:0] b_ahead;
    wire               a_head;
    wire               b_head;
    reg                past_valid = 1'b0;

    assign push = s_valid && s_ready;
    assign pop  = m_valid && m_ready;

    fl_formal_fifo_ref #(
        .WIDTH  (WIDTH),
        .LEVEL_W(LEVEL_W)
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
        .level  (model_level),
        .a_in   (a_in),
        .b_in   (b_in),
        .a_ahead(a_ahead),
        .b_ahead(b_ahead),
        .a_head (a_head),
        .b_head (b_head)
    );

    always @(posedge clk) begin
        past_valid <= 1'b1;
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
            a_level_count : assert (level == model_level);
            a_level_bound : assert (model_level <= LEVEL_FULL);
            a_m_valid_level : assert (m_valid == (model_level != LEVEL_ZERO));
            a_s_ready_not_full : assert ((model_level == LEVEL_FULL) || s_ready);
            a_word_a : assert (!(a_head && m_valid) || (m_data == val_a));
            a_word_b : assert (!(b_head && m_valid) || (m_data == val_b));
        end
    end

    // Reachability: both words stored at once, and B reaching the head.
    always @* begin
        if (past_valid && !rst) begin
            c_both_stored : cover (a_in && b_in);
            c_b_at_head : cover (b_head && !a_in && m_valid);
            c_full : cover (model_level == LEVEL_FULL);
        end
    end

endmodule
