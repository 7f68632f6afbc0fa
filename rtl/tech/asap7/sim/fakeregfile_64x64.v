// fakeregfile_64x64: simulation model of the ASAP7 fakeregfile_64x64 1R1W register-file macro
// (64 words of 64 bits), pins as in the platform LEF and Liberty.
//
// Write port (wclk): wen_in high writes the bits of wdata_in selected by wmask_in
// (1 = write the bit) to waddr_in. Read port (rclk): ren_in high reads raddr_in
// into rdata_out (one-cycle read); rdata_out holds while ren_in is low. A read of
// the address written at the same edge returns X (modelled for rclk == wclk).
// The mask polarity is assumed active high; the Liberty view does not state it.
// For RTL simulation only; synthesis and layout use the LEF and Liberty views.
module fakeregfile_64x64 (
    // Read port
    input  wire          rclk,
    input  wire          ren_in,
    input  wire [5:0]    raddr_in,
    output reg  [63:0]   rdata_out,
    // Write port
    input  wire          wclk,
    input  wire          wen_in,
    input  wire [5:0]    waddr_in,
    input  wire [63:0]   wdata_in,
    input  wire [63:0]   wmask_in
);

    reg [63:0] mem[0:63];

    always @(posedge wclk) begin
        if (wen_in) begin
            mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
        end
    end

    always @(posedge rclk) begin
        if (ren_in) begin
            if (wen_in && (waddr_in == raddr_in)) begin
                rdata_out <= {64{1'bx}};
            end else begin
                rdata_out <= mem[raddr_in];
            end
        end
    end

endmodule
