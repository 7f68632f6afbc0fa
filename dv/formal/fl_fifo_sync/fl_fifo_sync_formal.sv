// fl_fifo_sync_formal: formal harness for fl_fifo_sync (read with read_slang).
//
// Two arbitrary words: val_a and val_b are free inputs held constant (read_slang
// does not honour the anyconst attribute). When the environment pushes val_a
// with pick_a high, that word is tracked as A; a later push of val_b with
// pick_b high, while A is stored, is tracked as B. The harness counts the words
// ahead of each tracked word; when that count is zero the word is at the head
// and m_data must equal it, so A and B leave in order and with their values.
// The level is checked against a push/pop counter. No assumption is made on
// the source or sink behaviour. The same properties are concurrent SVA in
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
    localparam [LEVEL_W-1:0] LEVEL_ONE = {{(LEVEL_W - 1) {1'b0}}, 1'b1};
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

    reg                past_valid = 1'b0;
    reg  [  WIDTH-1:0] val_a_d;
    reg  [  WIDTH-1:0] val_b_d;
    reg  [LEVEL_W-1:0] model_level;
    reg                a_in;
    reg                b_in;
    reg  [LEVEL_W-1:0] a_ahead;
    reg  [LEVEL_W-1:0] b_ahead;
    wire               push;
    wire               pop;
    wire [LEVEL_W-1:0] ahead_at_push;
    wire               push_a;
    wire               push_b;

    assign push          = s_valid && s_ready;
    assign pop           = m_valid && m_ready;
    assign ahead_at_push = pop ? model_level - LEVEL_ONE : model_level;
    assign push_a        = push && pick_a && (s_data == val_a) && !a_in && !b_in;
    assign push_b        = push && pick_b && (s_data == val_b) && a_in && !b_in;

    always @(posedge clk) begin
        past_valid <= 1'b1;
        val_a_d    <= val_a;
        val_b_d    <= val_b;
    end

    always @(posedge clk) begin
        if (rst) begin
            model_level <= LEVEL_ZERO;
        end else if (push && !pop) begin
            model_level <= model_level + LEVEL_ONE;
        end else if (pop && !push) begin
            model_level <= model_level - LEVEL_ONE;
        end
    end

    // Tracked word A: position from the head.
    always @(posedge clk) begin
        if (rst) begin
            a_in    <= 1'b0;
            a_ahead <= LEVEL_ZERO;
        end else if (push_a) begin
            a_in    <= 1'b1;
            a_ahead <= ahead_at_push;
        end else if (a_in && pop) begin
            if (a_ahead == LEVEL_ZERO) begin
                a_in <= 1'b0;
            end else begin
                a_ahead <= a_ahead - LEVEL_ONE;
            end
        end
    end

    // Tracked word B, pushed after A.
    always @(posedge clk) begin
        if (rst) begin
            b_in    <= 1'b0;
            b_ahead <= LEVEL_ZERO;
        end else if (push_b) begin
            b_in    <= 1'b1;
            b_ahead <= ahead_at_push;
        end else if (b_in && pop) begin
            if (b_ahead == LEVEL_ZERO) begin
                b_in <= 1'b0;
            end else begin
                b_ahead <= b_ahead - LEVEL_ONE;
            end
        end
    end

    // Environment
    always @* begin
        if (!past_valid) begin
            m_reset : assume (rst);
        end
        if (past_valid) begin
            m_val_a_const : assume (val_a == val_a_d);
            m_val_b_const : assume (val_b == val_b_d);
        end
    end

    // Properties (checked out of reset)
    always @* begin
        if (past_valid && !rst) begin
            a_level_count : assert (level == model_level);
            a_level_bound : assert (model_level <= LEVEL_FULL);
            a_m_valid_level : assert (m_valid == (model_level != LEVEL_ZERO));
            a_s_ready_not_full : assert ((model_level == LEVEL_FULL) || s_ready);
            a_word_a : assert (!(a_in && (a_ahead == LEVEL_ZERO) && m_valid) || (m_data == val_a));
            a_word_b : assert (!(b_in && (b_ahead == LEVEL_ZERO) && m_valid) || (m_data == val_b));
        end
    end

    // Reachability: both words stored at once, and B reaching the head.
    always @* begin
        if (past_valid && !rst) begin
            c_both_stored : cover (a_in && b_in);
            c_b_at_head : cover (b_in && !a_in && (b_ahead == LEVEL_ZERO) && m_valid);
            c_full : cover (model_level == LEVEL_FULL);
        end
    end

endmodule
