// fakeram7_256x256: simulation model of the ASAP7 fakeram7_256x256 one-port SRAM macro
// (256 words of 256 bits), pins as in the platform LEF and Liberty.
//
// At the rising edge of clk with ce_in high: we_in high writes wd_in to addr_in
// (whole word, no mask); we_in low reads addr_in into rd_out (one-cycle read).
// rd_out is undefined (X) after a write cycle and holds while ce_in is low.
// For RTL simulation only; synthesis and layout use the LEF and Liberty views.
module fakeram7_256x256 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [7:0]    addr_in,
    input  wire [255:0]   wd_in,
    output reg  [255:0]   rd_out
);

    reg [255:0] mem[0:255];

    always @(posedge clk) begin
        if (ce_in && we_in) begin
            mem[addr_in] <= wd_in;
        end
    end

    always @(posedge clk) begin
        if (ce_in) begin
            if (we_in) begin
                rd_out <= {256{1'bx}};
            end else begin
                rd_out <= mem[addr_in];
            end
        end
    end

endmodule
