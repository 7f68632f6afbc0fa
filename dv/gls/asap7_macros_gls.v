// Gate-level simulation models of the ASAP7 fakeram7 and fakeregfile macros that
// rtl/tech/asap7/fl_ram_sp_macro.v and fl_ram_1r1w_macro.v can instantiate (the list in
// syn/asap7_macros.txt). For the gate-level harness only (dv/gls/run_gls.py): no RTL file list
// names this file, and it defines the same module names as the RTL models of
// rtl/tech/asap7/asap7_sim.f, so the two cannot be compiled together.
//
// Written from the platform's views of each macro: pin names and widths from its LEF, clocks,
// memory_read and memory_write groups (one-cycle read, synchronous write) and setup and hold
// arcs from its NLDM Liberty. The platform's Verilog models are not used.
// fakeram7_<D>x<W>, one port: at a rising clk with ce_in high, we_in high writes wd_in to
// addr_in (whole word, no mask) and we_in low reads addr_in into rd_out. rd_out holds its
// value in every other cycle (ce_in low, or a write).
// fakeregfile_<D>x<W>, 1R1W: at a rising wclk with wen_in high, the bits of wdata_in whose
// wmask_in bit is 1 are written to waddr_in (the Liberty does not state the mask polarity:
// active high assumed, as the wrapper does). At a rising rclk with ren_in high, raddr_in is
// read into rdata_out; rdata_out holds otherwise. A read of the word written at the same edge
// (rclk and wclk rising together) returns X in the bits that the write changes.
// Unknowns: known inputs and a clean clock edge give no X. An X or Z enable, address or mask
// bit, or a clock change that may be a rising edge (0 to X, X to 1), gives X in whatever it
// may have changed: each word that the address may select becomes the merge of its old and
// new value (X where they differ), and the read data the merge of its held value and every
// word that may have been read.
// Timing: the netlist runs without delays (-gno-specify). The inputs are sampled as they
// were SAMPLE_SKEW (1 ps) before the edge, so that the flops that drive them on the same edge,
// and a clock that reaches the macro some delta cycles after them, give the clocked result.
// The outputs change at the edge, in the non-blocking region.
`timescale 1ns / 1ps

// One-port fakeram7 of DEPTH words of WIDTH bits.
module fl_gls_ram_sp #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 21
) (
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [$clog2(DEPTH)-1:0] addr_in,
    input  wire [        WIDTH-1:0] wd_in,
    output reg  [        WIDTH-1:0] rd_out
);

    localparam integer ADDR_W = $clog2(DEPTH);
    localparam real SAMPLE_SKEW = 0.001;

    wire              ce_s;
    wire              we_s;
    wire [ADDR_W-1:0] addr_s;
    wire [ WIDTH-1:0] wd_s;
    reg  [ WIDTH-1:0] mem     [0:DEPTH-1];
    reg               clk_last;
    reg               edge_clean;
    reg               edge_maybe;
    reg               rd_en;
    reg               wr_en;
    reg               sel;
    reg               any;
    reg  [ WIDTH-1:0] rd_word;
    integer           i;

    assign #(SAMPLE_SKEW) ce_s = ce_in;
    assign #(SAMPLE_SKEW) we_s = we_in;
    assign #(SAMPLE_SKEW) addr_s = addr_in;
    assign #(SAMPLE_SKEW) wd_s = wd_in;

    // X in every bit where a and b differ (or either is X or Z).
    function [WIDTH-1:0] merge;
        input [WIDTH-1:0] a;
        input [WIDTH-1:0] b;
        begin
            merge = a ^ ((a ^ b) & {WIDTH{1'bx}});
        end
    endfunction

    always @(clk) begin
        edge_clean = (clk_last === 1'b0) && (clk === 1'b1);
        edge_maybe = !edge_clean && (clk !== 1'b0) && (clk_last !== 1'b1);
        clk_last   = clk;
        if (edge_clean || edge_maybe) begin
            rd_en = ce_s & ~we_s;
            wr_en = ce_s & we_s;
            if (edge_maybe) begin
                rd_en = rd_en & 1'bx;
                wr_en = wr_en & 1'bx;
            end
            // Read first: the word before this edge's write (a one-port macro does either).
            if (rd_en !== 1'b0) begin
                if (^addr_s !== 1'bx) begin
                    rd_word = mem[addr_s];
                end else begin
                    rd_word = {WIDTH{1'bx}};
                    any = 1'b0;
                    for (i = 0; i < DEPTH; i = i + 1) begin
                        if ((addr_s == i) !== 1'b0) begin
                            rd_word = any ? merge(rd_word, mem[i]) : mem[i];
                            any = 1'b1;
                        end
                    end
                end
                rd_out <= (rd_en === 1'b1) ? rd_word : merge(rd_out, rd_word);
            end
            if (wr_en !== 1'b0) begin
                if ((wr_en === 1'b1) && (^addr_s !== 1'bx)) begin
                    mem[addr_s] = wd_s;
                end else begin
                    for (i = 0; i < DEPTH; i = i + 1) begin
                        sel = wr_en & (addr_s == i);
                        if (sel === 1'b1) begin
                            mem[i] = wd_s;
                        end else if (sel !== 1'b0) begin
                            mem[i] = merge(mem[i], wd_s);
                        end
                    end
                end
            end
        end
    end

endmodule

// 1R1W fakeregfile of DEPTH words of WIDTH bits, bit write mask.
module fl_gls_ram_1r1w #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 64
) (
    // Read port
    input  wire                     rclk,
    input  wire                     ren_in,
    input  wire [$clog2(DEPTH)-1:0] raddr_in,
    output reg  [        WIDTH-1:0] rdata_out,
    // Write port
    input  wire                     wclk,
    input  wire                     wen_in,
    input  wire [$clog2(DEPTH)-1:0] waddr_in,
    input  wire [        WIDTH-1:0] wdata_in,
    input  wire [        WIDTH-1:0] wmask_in
);

    localparam integer ADDR_W = $clog2(DEPTH);
    localparam real SAMPLE_SKEW = 0.001;

    wire              ren_s;
    wire [ADDR_W-1:0] raddr_s;
    wire              wen_s;
    wire [ADDR_W-1:0] waddr_s;
    wire [ WIDTH-1:0] wdata_s;
    wire [ WIDTH-1:0] wmask_s;
    reg  [ WIDTH-1:0] mem       [0:DEPTH-1];
    // Read port state
    reg               rclk_last;
    reg               r_clean;
    reg               r_maybe;
    reg               r_en;
    reg               r_any;
    reg  [ WIDTH-1:0] r_word;
    // The last read edge, for a write at the same edge: time, enable, address, the new rdata.
    realtime          r_time;
    reg               r_en_last;
    reg  [ADDR_W-1:0] r_addr_last;
    reg  [ WIDTH-1:0] r_next_last;
    // Write port state
    reg               wclk_last;
    reg               w_clean;
    reg               w_maybe;
    reg               w_en;
    reg               w_sel;
    reg               w_coll;
    // The last write edge, for a read at the same edge: time, enable, address, data, mask.
    realtime          w_time;
    reg               w_en_last;
    reg  [ADDR_W-1:0] w_addr_last;
    reg  [ WIDTH-1:0] w_data_last;
    reg  [ WIDTH-1:0] w_mask_last;
    integer           i;

    assign #(SAMPLE_SKEW) ren_s = ren_in;
    assign #(SAMPLE_SKEW) raddr_s = raddr_in;
    assign #(SAMPLE_SKEW) wen_s = wen_in;
    assign #(SAMPLE_SKEW) waddr_s = waddr_in;
    assign #(SAMPLE_SKEW) wdata_s = wdata_in;
    assign #(SAMPLE_SKEW) wmask_s = wmask_in;

    // No edge seen yet (a time no edge can have).
    initial begin
        r_time = -1.0;
        w_time = -1.0;
    end

    function [WIDTH-1:0] merge;
        input [WIDTH-1:0] a;
        input [WIDTH-1:0] b;
        begin
            merge = a ^ ((a ^ b) & {WIDTH{1'bx}});
        end
    endfunction

    // The word old after a masked write of data: mask 1 takes data, 0 keeps old, X merges.
    function [WIDTH-1:0] masked;
        input [WIDTH-1:0] old;
        input [WIDTH-1:0] data;
        input [WIDTH-1:0] mask;
        integer b;
        begin
            for (b = 0; b < WIDTH; b = b + 1) begin
                if (mask[b] === 1'b1) begin
                    masked[b] = data[b];
                end else if (mask[b] === 1'b0) begin
                    masked[b] = old[b];
                end else begin
                    masked[b] = old[b] ^ ((old[b] ^ data[b]) & 1'bx);
                end
            end
        end
    endfunction

    // Read port. The storage is written with non-blocking assignments, so a read sees the
    // words as they were before this edge whichever port's process runs first.
    always @(rclk) begin
        r_clean   = (rclk_last === 1'b0) && (rclk === 1'b1);
        r_maybe   = !r_clean && (rclk !== 1'b0) && (rclk_last !== 1'b1);
        rclk_last = rclk;
        if (r_clean || r_maybe) begin
            r_en = r_maybe ? (ren_s & 1'bx) : ren_s;
            if (r_en !== 1'b0) begin
                if (^raddr_s !== 1'bx) begin
                    r_word = mem[raddr_s];
                end else begin
                    r_word = {WIDTH{1'bx}};
                    r_any  = 1'b0;
                    for (i = 0; i < DEPTH; i = i + 1) begin
                        if ((raddr_s == i) !== 1'b0) begin
                            r_word = r_any ? merge(r_word, mem[i]) : mem[i];
                            r_any  = 1'b1;
                        end
                    end
                end
                // A write processed earlier at this edge to the word read.
                if (w_time == $realtime) begin
                    w_coll = r_en & w_en_last & (w_addr_last == raddr_s);
                    if (w_coll !== 1'b0) begin
                        r_word = merge(r_word, masked(r_word, w_data_last, w_mask_last));
                    end
                end
                r_next_last = (r_en === 1'b1) ? r_word : merge(rdata_out, r_word);
                rdata_out <= r_next_last;
            end
            r_time      = $realtime;
            r_en_last   = r_en;
            r_addr_last = raddr_s;
        end
    end

    // Write port.
    always @(wclk) begin
        w_clean   = (wclk_last === 1'b0) && (wclk === 1'b1);
        w_maybe   = !w_clean && (wclk !== 1'b0) && (wclk_last !== 1'b1);
        wclk_last = wclk;
        if (w_clean || w_maybe) begin
            w_en = w_maybe ? (wen_s & 1'bx) : wen_s;
            if (w_en !== 1'b0) begin
                if ((w_en === 1'b1) && (^waddr_s !== 1'bx)) begin
                    mem[waddr_s] <= masked(mem[waddr_s], wdata_s, wmask_s);
                end else begin
                    for (i = 0; i < DEPTH; i = i + 1) begin
                        w_sel = w_en & (waddr_s == i);
                        if (w_sel === 1'b1) begin
                            mem[i] <= masked(mem[i], wdata_s, wmask_s);
                        end else if (w_sel !== 1'b0) begin
                            mem[i] <= merge(mem[i], masked(mem[i], wdata_s, wmask_s));
                        end
                    end
                end
                // A read processed earlier at this edge of the word written.
                if ((r_time == $realtime) && (r_en_last !== 1'b0)) begin
                    w_coll = w_en & (waddr_s == r_addr_last);
                    if (w_coll !== 1'b0) begin
                        rdata_out <= merge(r_next_last, masked(r_next_last, wdata_s, wmask_s));
                    end
                end
            end
            w_time      = $realtime;
            w_en_last   = w_en;
            w_addr_last = waddr_s;
            w_data_last = wdata_s;
            w_mask_last = wmask_s;
        end
    end

endmodule

// The macros, by name, each an instance of the model of its kind and size.
`define FL_GLS_FAKERAM7(NAME, D, W)                                                         \
module NAME (                                                                               \
    input  wire                 clk,                                                        \
    input  wire                 ce_in,                                                      \
    input  wire                 we_in,                                                      \
    input  wire [$clog2(D)-1:0] addr_in,                                                    \
    input  wire [        W-1:0] wd_in,                                                      \
    output wire [        W-1:0] rd_out                                                      \
);                                                                                          \
    fl_gls_ram_sp #(.DEPTH(D), .WIDTH(W)) u_model (                                         \
        .clk(clk), .ce_in(ce_in), .we_in(we_in), .addr_in(addr_in), .wd_in(wd_in),          \
        .rd_out(rd_out));                                                                   \
endmodule

`define FL_GLS_FAKEREGFILE(NAME, D, W)                                                      \
module NAME (                                                                               \
    input  wire                 rclk,                                                       \
    input  wire                 ren_in,                                                     \
    input  wire [$clog2(D)-1:0] raddr_in,                                                   \
    output wire [        W-1:0] rdata_out,                                                  \
    input  wire                 wclk,                                                       \
    input  wire                 wen_in,                                                     \
    input  wire [$clog2(D)-1:0] waddr_in,                                                   \
    input  wire [        W-1:0] wdata_in,                                                   \
    input  wire [        W-1:0] wmask_in                                                    \
);                                                                                          \
    fl_gls_ram_1r1w #(.DEPTH(D), .WIDTH(W)) u_model (                                       \
        .rclk(rclk), .ren_in(ren_in), .raddr_in(raddr_in), .rdata_out(rdata_out),           \
        .wclk(wclk), .wen_in(wen_in), .waddr_in(waddr_in), .wdata_in(wdata_in),             \
        .wmask_in(wmask_in));                                                               \
endmodule

`FL_GLS_FAKERAM7(fakeram7_64x21, 64, 21)
`FL_GLS_FAKERAM7(fakeram7_64x25, 64, 25)
`FL_GLS_FAKERAM7(fakeram7_64x28, 64, 28)
`FL_GLS_FAKERAM7(fakeram7_64x256, 64, 256)
`FL_GLS_FAKERAM7(fakeram7_128x64, 128, 64)
`FL_GLS_FAKERAM7(fakeram7_256x32, 256, 32)
`FL_GLS_FAKERAM7(fakeram7_256x34, 256, 34)
`FL_GLS_FAKERAM7(fakeram7_256x256, 256, 256)
`FL_GLS_FAKERAM7(fakeram7_2048x39, 2048, 39)
`FL_GLS_FAKEREGFILE(fakeregfile_32x46, 32, 46)
`FL_GLS_FAKEREGFILE(fakeregfile_64x64, 64, 64)
`FL_GLS_FAKEREGFILE(fakeregfile_128x64, 128, 64)

`undef FL_GLS_FAKERAM7
`undef FL_GLS_FAKEREGFILE
