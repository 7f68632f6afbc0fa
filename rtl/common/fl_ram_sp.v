// fl_ram_sp: single-port synchronous RAM, behavioural model.
//
// One access per cycle when en is high: we high writes wdata to addr; we low
// reads addr. rdata is valid in the cycle after a read and holds its value until
// the next read; a write never changes rdata (no read-during-write data).
// No write mask. An address >= DEPTH is a usage error (the bound checker flags it):
// the write is dropped and the read data is undefined. rdata is undefined until
// the first read. Storage and rdata are not reset.
// The technology version (rtl/tech/asap7/fl_ram_sp.v) has the same ports and
// behaviour and maps large arrays to macros.
module fl_ram_sp #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input  wire                                     clk,
    // Access port
    input  wire                                     en,
    input  wire                                     we,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input  wire [                          WIDTH-1:0] wdata,
    output wire [                          WIDTH-1:0] rdata
);

    initial begin
        if (DEPTH < 1) begin
            $error("fl_ram_sp: DEPTH must be at least 1");
            $finish;
        end
        if (WIDTH < 1) begin
            $error("fl_ram_sp: WIDTH must be at least 1");
            $finish;
        end
    end

    reg [WIDTH-1:0] mem[0:DEPTH-1];
    reg [WIDTH-1:0] rdata_reg;

    always @(posedge clk) begin
        if (en && we) begin
            mem[addr] <= wdata;
        end
    end

    always @(posedge clk) begin
        if (en && !we) begin
            rdata_reg <= mem[addr];
        end
    end

    assign rdata = rdata_reg;

endmodule
