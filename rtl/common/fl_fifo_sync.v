// fl_fifo_sync: single-clock FIFO with flop storage, any DEPTH >= 2.
//
// Source: s_valid/s_ready push. Destination: m_valid/m_ready pop; m_data is read
// combinationally from the storage at the registered read pointer and is stable
// while m_valid is high and m_ready low. m_valid is a register.
// Latency: a word pushed in cycle t is at m_valid in cycle t+1.
// Throughput: one push and one pop per cycle. When full, a push is accepted in
// the same cycle as a pop (s_ready = !full || m_ready): this is the only
// combinational path from m_ready to s_ready; when not full s_ready is a register.
// Pointers wrap by comparison with DEPTH-1, so DEPTH need not be a power of two.
// level is the registered number of stored words (0..DEPTH).
// Reset: pointers, level and flags, and the top CTRL_W bits of every storage word (a field
// that the consumer decodes into control, e.g. an index, reads 0 while the FIFO is empty
// instead of a value never written); the other storage bits are not reset.
module fl_fifo_sync #(
    parameter integer WIDTH  = 32,
    parameter integer DEPTH  = 4,
    parameter integer CTRL_W = 0
) (
    input  wire                           clk,
    input  wire                           rst,
    // Source (push) interface
    input  wire                           s_valid,
    output wire                           s_ready,
    input  wire [              WIDTH-1:0] s_data,
    // Destination (pop) interface
    output wire                           m_valid,
    input  wire                           m_ready,
    output wire [              WIDTH-1:0] m_data,
    // Fill level
    output wire [$clog2(DEPTH + 1) - 1:0] level
);

    localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam integer LEVEL_W = $clog2(DEPTH + 1);
    localparam integer LAST_I = DEPTH - 1;
    localparam integer FULL_I = DEPTH;
    localparam [PTR_W-1:0] PTR_LAST = LAST_I[PTR_W-1:0];
    localparam [PTR_W-1:0] PTR_ONE = {{(PTR_W - 1) {1'b0}}, 1'b1};
    localparam [LEVEL_W-1:0] LEVEL_FULL = FULL_I[LEVEL_W-1:0];
    localparam [LEVEL_W-1:0] LEVEL_ONE = {{(LEVEL_W - 1) {1'b0}}, 1'b1};

    initial begin
        if (WIDTH < 1) begin
            $error("fl_fifo_sync: WIDTH must be at least 1");
            $finish;
        end
        if (DEPTH < 2) begin
            $error("fl_fifo_sync: DEPTH must be at least 2");
            $finish;
        end
        if (CTRL_W < 0 || CTRL_W > WIDTH) begin
            $error("fl_fifo_sync: CTRL_W must be 0..WIDTH");
            $finish;
        end
    end

    localparam integer DATA_W = WIDTH - CTRL_W;

    reg  [  PTR_W-1:0] wr_ptr_reg;
    reg  [  PTR_W-1:0] wr_ptr_next;
    reg  [  PTR_W-1:0] rd_ptr_reg;
    reg  [  PTR_W-1:0] rd_ptr_next;
    reg  [LEVEL_W-1:0] level_reg;
    reg  [LEVEL_W-1:0] level_next;
    reg                full_reg;
    reg                valid_reg;
    wire               push;
    wire               pop;

    assign s_ready = ~full_reg | m_ready;
    assign m_valid = valid_reg;
    assign push    = s_valid & s_ready;
    assign pop     = valid_reg & m_ready;
    assign level   = level_reg;

    // Pointer wrap by comparison (no modulo).
    always @* begin
        wr_ptr_next = wr_ptr_reg;
        if (push) begin
            wr_ptr_next = (wr_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : wr_ptr_reg + PTR_ONE;
        end
    end

    always @* begin
        rd_ptr_next = rd_ptr_reg;
        if (pop) begin
            rd_ptr_next = (rd_ptr_reg == PTR_LAST) ? {PTR_W{1'b0}} : rd_ptr_reg + PTR_ONE;
        end
    end

    always @* begin
        case ({
            push, pop
        })
            2'b10:   level_next = level_reg + LEVEL_ONE;
            2'b01:   level_next = level_reg - LEVEL_ONE;
            default: level_next = level_reg;
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            wr_ptr_reg <= {PTR_W{1'b0}};
            rd_ptr_reg <= {PTR_W{1'b0}};
            level_reg  <= {LEVEL_W{1'b0}};
            full_reg   <= 1'b0;
            valid_reg  <= 1'b0;
        end else begin
            wr_ptr_reg <= wr_ptr_next;
            rd_ptr_reg <= rd_ptr_next;
            level_reg  <= level_next;
            full_reg   <= level_next == LEVEL_FULL;
            valid_reg  <= level_next != {LEVEL_W{1'b0}};
        end
    end

    // ------------------------------------------------------------------ storage
    genvar gw;
    generate
        if (CTRL_W > 0) begin : g_ctrl
            reg [CTRL_W-1:0] ctrl_mem[0:DEPTH-1];

            for (gw = 0; gw < DEPTH; gw = gw + 1) begin : g_word
                localparam [PTR_W-1:0] WORD_IDX = gw;

                always @(posedge clk) begin
                    if (rst) begin
                        ctrl_mem[gw] <= {CTRL_W{1'b0}};
                    end else if (push && (wr_ptr_reg == WORD_IDX)) begin
                        ctrl_mem[gw] <= s_data[WIDTH-1-:CTRL_W];
                    end
                end
            end

            assign m_data[WIDTH-1-:CTRL_W] = ctrl_mem[rd_ptr_reg];
        end
        if (DATA_W > 0) begin : g_data
            reg [DATA_W-1:0] mem[0:DEPTH-1];

            always @(posedge clk) begin
                if (push) begin
                    mem[wr_ptr_reg] <= s_data[DATA_W-1:0];
                end
            end

            assign m_data[DATA_W-1:0] = mem[rd_ptr_reg];
        end
    endgenerate

endmodule
