// fl_credit: credit counter, starts at MAX after reset.
//
// take consumes a credit and give returns one; take and give in the same cycle
// cancel. count is the registered number of credits and avail is a register equal
// to (count != 0). Latency: count and avail reflect take/give in the next cycle.
// take when count == 0 and give when count == MAX are usage errors (flagged by
// the bound checker); the count then saturates at 0 or MAX instead of wrapping.
module fl_credit #(
    parameter integer MAX = 4
) (
    input  wire                         clk,
    input  wire                         rst,
    // Credit consumed / returned this cycle
    input  wire                         take,
    input  wire                         give,
    // Credit state
    output wire                         avail,
    output wire [$clog2(MAX + 1) - 1:0] count
);

    localparam integer CNT_W = $clog2(MAX + 1);
    localparam integer MAX_I = MAX;
    localparam [CNT_W-1:0] COUNT_MAX = MAX_I[CNT_W-1:0];
    localparam [CNT_W-1:0] COUNT_ONE = {{(CNT_W - 1) {1'b0}}, 1'b1};

    initial begin
        if (MAX < 1) begin
            $error("fl_credit: MAX must be at least 1");
            $finish;
        end
    end

    reg [CNT_W-1:0] count_reg;
    reg [CNT_W-1:0] count_next;
    reg             avail_reg;

    always @* begin
        count_next = count_reg;
        if (give && !take && (count_reg != COUNT_MAX)) begin
            count_next = count_reg + COUNT_ONE;
        end else if (take && !give && (count_reg != {CNT_W{1'b0}})) begin
            count_next = count_reg - COUNT_ONE;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            count_reg <= COUNT_MAX;
            avail_reg <= 1'b1;
        end else begin
            count_reg <= count_next;
            avail_reg <= count_next != {CNT_W{1'b0}};
        end
    end

    assign avail = avail_reg;
    assign count = count_reg;

endmodule
