// fl_ram_1r1w: one-write one-read synchronous RAM (single clock), behavioural model.
//
// wen writes wdata to waddr. ren reads raddr; rdata is valid in the cycle after
// ren and holds its value until the next read. Reading the address written in
// the same cycle is a usage error (the bound checker flags it; the data returned
// is undefined in the macro versions). An address >= DEPTH is a usage error.
// rdata is undefined until the first read. Storage and rdata are not reset.
// The technology version (rtl/tech/asap7/fl_ram_1r1w.v) has the same ports and
// behaviour and maps large arrays to register-file macros.
module fl_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                                     clk,
    // Write port
    input  wire                                     wen,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] waddr,
    input  wire [                          WIDTH-1:0] wdata,
    // Read port
    input  wire                                     ren,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] raddr,
    output wire [                          WIDTH-1:0] rdata
);

    initial begin
        if (DEPTH < 1) begin
            $error("fl_ram_1r1w: DEPTH must be at least 1");
            $finish;
        end
        if (WIDTH < 1) begin
            $error("fl_ram_1r1w: WIDTH must be at least 1");
            $finish;
        end
    end

    reg [WIDTH-1:0] mem[0:DEPTH-1];
    reg [WIDTH-1:0] rdata_reg;

    always @(posedge clk) begin
        if (wen) begin
            mem[waddr] <= wdata;
        end
    end

    always @(posedge clk) begin
        if (ren) begin
            rdata_reg <= mem[raddr];
        end
    end

    assign rdata = rdata_reg;

endmodule
