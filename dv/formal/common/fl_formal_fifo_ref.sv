// fl_formal_fifo_ref: reference of a first-in first-out store for the formal
// harnesses (read with read_slang).
//
// Counts the words held (pushes minus pops) and tracks two arbitrary words: a
// push of val_a with pick_a high, while no word is tracked, is tracked as A; a
// later push of val_b with pick_b high, while A is held, is tracked as B. For
// each tracked word the reference counts the words ahead of it; a_head and
// b_head are high while that count is zero, where a store that keeps order and
// values shows that word at its output. val_a, val_b, pick_a and pick_b are
// free inputs of the harness; the reference assumes val_a and val_b constant
// (read_slang does not honour the anyconst attribute), since a tracked word is
// compared with them for as long as it is held.
module fl_formal_fifo_ref #(
    parameter integer WIDTH   = 4,
    parameter integer LEVEL_W = 2
) (
    input  wire               clk,
    input  wire               rst,
    // Handshakes of the store under proof
    input  wire               push,
    input  wire               pop,
    input  wire [  WIDTH-1:0] s_data,
    // Choice of the tracked words
    input  wire               pick_a,
    input  wire               pick_b,
    input  wire [  WIDTH-1:0] val_a,
    input  wire [  WIDTH-1:0] val_b,
    // Reference state
    output reg  [LEVEL_W-1:0] level,
    output reg                a_in,
    output reg                b_in,
    output reg  [LEVEL_W-1:0] a_ahead,
    output reg  [LEVEL_W-1:0] b_ahead,
    output wire               a_head,
    output wire               b_head
);

    localparam [LEVEL_W-1:0] LEVEL_ZERO = {LEVEL_W{1'b0}};
    localparam [LEVEL_W-1:0] LEVEL_ONE = {{(LEVEL_W - 1) {1'b0}}, 1'b1};

    wire [LEVEL_W-1:0] ahead_at_push;
    wire               push_a;
    wire               push_b;
    reg                past_valid = 1'b0;
    reg  [  WIDTH-1:0] val_a_d;
    reg  [  WIDTH-1:0] val_b_d;

    assign ahead_at_push = pop ? level - LEVEL_ONE : level;
    assign push_a        = push && pick_a && (s_data == val_a) && !a_in && !b_in;
    assign push_b        = push && pick_b && (s_data == val_b) && a_in && !b_in;
    assign a_head        = a_in && (a_ahead == LEVEL_ZERO);
    assign b_head        = b_in && (b_ahead == LEVEL_ZERO);

    // The tracked values are arbitrary constants.
    always @(posedge clk) begin
        past_valid <= 1'b1;
        val_a_d    <= val_a;
        val_b_d    <= val_b;
    end

    always @* begin
        if (past_valid) begin
            m_val_a_const : assume (val_a == val_a_d);
            m_val_b_const : assume (val_b == val_b_d);
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            level <= LEVEL_ZERO;
        end else if (push && !pop) begin
            level <= level + LEVEL_ONE;
        end else if (pop && !push) begin
            level <= level - LEVEL_ONE;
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

endmodule
