// fakeram7_64x21: simulation model of the ASAP7 fakeram7_64x21 one-port SRAM macro
// (64 words of 21 bits), pins as in the platform LEF and Liberty.
//
// At the rising edge of clk with ce_in high: we_in high writes wd_in to addr_in
// (whole word, no mask); we_in low reads addr_in into rd_out (one-cycle read).
// rd_out is undefined (X) after a write cycle and holds while ce_in is low.
// For RTL simulation only; synthesis and layout use the LEF and Liberty views.
module fakeram7_64x21 (
    input  wire          clk,
    input  wire          ce_in,
    input  wire          we_in,
    input  wire [5:0]    addr_in,
    input  wire [20:0]   wd_in,
    output reg  [20:0]   rd_out
);

    reg [20:0] mem[0:63];

    always @(posedge clk) begin
        if (ce_in && we_in) begin
            mem[addr_in] <= wd_in;
        end
    end

    always @(posedge clk) begin
        if (ce_in) begin
            if (we_in) begin
                rd_out <= {21{1'bx}};
            end else begin
                rd_out <= mem[addr_in];
            end
        end
    end

endmodule
