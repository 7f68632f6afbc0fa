// fl_ram_sp_macro: one ASAP7 fakeram7 one-port SRAM macro chosen by size.
//
// MACRO_DEPTH x MACRO_WIDTH must be one of the fakeram7 sizes that have both LEF
// and Liberty views in the platform: 64x21, 64x25, 64x28, 64x256, 128x64, 256x32,
// 256x34, 256x256, 2048x39. Ports map one to one onto the macro pins (clk, ce_in,
// we_in, addr_in, wd_in, rd_out): one-cycle read, whole-word write, rd_out
// undefined after a write and not guaranteed to hold while ce is low.
// Used only by the ASAP7 fl_ram_sp tiling.
module fl_ram_sp_macro #(
    parameter integer MACRO_DEPTH = 64,
    parameter integer MACRO_WIDTH = 21
) (
    input  wire                           clk,
    input  wire                           ce,
    input  wire                           we,
    input  wire [$clog2(MACRO_DEPTH)-1:0] addr,
    input  wire [        MACRO_WIDTH-1:0] wd,
    output wire [        MACRO_WIDTH-1:0] rd
);

    generate
        if ((MACRO_DEPTH == 64) && (MACRO_WIDTH == 21)) begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
        end else if ((MACRO_DEPTH == 64) && (MACRO_WIDTH == 25)) begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
        end else if ((MACRO_DEPTH == 64) && (MACRO_WIDTH == 28)) begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
        end else if ((MACRO_DEPTH == 64) && (MACRO_WIDTH == 256)) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
        end else if ((MACRO_DEPTH == 128) && (MACRO_WIDTH == 64)) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
        end else if ((MACRO_DEPTH == 256) && (MACRO_WIDTH == 32)) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
        end else if ((MACRO_DEPTH == 256) && (MACRO_WIDTH == 34)) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
        end else if ((MACRO_DEPTH == 256) && (MACRO_WIDTH == 256)) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
        end else if ((MACRO_DEPTH == 2048) && (MACRO_WIDTH == 39)) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
        end else begin : g_bad_size
            initial begin
                $error("fl_ram_sp_macro: no fakeram7 macro of this size");
                $finish;
            end
        end
    endgenerate

endmodule
