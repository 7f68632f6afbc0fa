// fl_ram_1r1w_macro: one ASAP7 fakeregfile 1R1W register-file macro chosen by size.
//
// MACRO_DEPTH x MACRO_WIDTH must be one of 32x46, 64x64, 128x64 (the fakeregfile
// sizes with LEF and Liberty views). Both macro clocks (rclk, wclk) are clk. The
// write mask wmask_in is tied to all ones (whole-word writes; the mask is assumed
// active high). One-cycle read; rdata is not guaranteed to hold between reads,
// and a read of the address written at the same edge is undefined.
// Used only by the ASAP7 fl_ram_1r1w tiling.
module fl_ram_1r1w_macro #(
    parameter integer MACRO_DEPTH = 64,
    parameter integer MACRO_WIDTH = 64
) (
    input  wire                           clk,
    // Write port
    input  wire                           wen,
    input  wire [$clog2(MACRO_DEPTH)-1:0] waddr,
    input  wire [        MACRO_WIDTH-1:0] wdata,
    // Read port
    input  wire                           ren,
    input  wire [$clog2(MACRO_DEPTH)-1:0] raddr,
    output wire [        MACRO_WIDTH-1:0] rdata
);

    localparam [MACRO_WIDTH-1:0] MASK_ALL = {MACRO_WIDTH{1'b1}};

    generate
        if ((MACRO_DEPTH == 32) && (MACRO_WIDTH == 46)) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (ren),
                .raddr_in (raddr),
                .rdata_out(rdata),
                .wclk     (clk),
                .wen_in   (wen),
                .waddr_in (waddr),
                .wdata_in (wdata),
                .wmask_in (MASK_ALL)
            );
        end else if ((MACRO_DEPTH == 64) && (MACRO_WIDTH == 64)) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (ren),
                .raddr_in (raddr),
                .rdata_out(rdata),
                .wclk     (clk),
                .wen_in   (wen),
                .waddr_in (waddr),
                .wdata_in (wdata),
                .wmask_in (MASK_ALL)
            );
        end else if ((MACRO_DEPTH == 128) && (MACRO_WIDTH == 64)) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (ren),
                .raddr_in (raddr),
                .rdata_out(rdata),
                .wclk     (clk),
                .wen_in   (wen),
                .waddr_in (waddr),
                .wdata_in (wdata),
                .wmask_in (MASK_ALL)
            );
        end else begin : g_bad_size
            initial begin
                $error("fl_ram_1r1w_macro: no fakeregfile macro of this size");
                $finish;
            end
        end
    endgenerate

endmodule
