// fl_ram_1r1w: one-write one-read synchronous RAM, ASAP7 version (same ports and
// behaviour as rtl/common/fl_ram_1r1w.v).
//
// Flops or fakeregfile 1R1W macros (32x46, 64x64, 128x64), whichever is smaller,
// chosen at elaboration: the tiling of the smallest footprint (area with halo plus a
// fixed cost per macro; N_BANKS banks in depth by N_SLICES slices, only the addressed
// bank's port enabled) against the flop array (flop and multiplexer area per bit);
// arrays above FLOP_MAX_BITS bits always take macros (the flow keeps none in flops).
// Latency: rdata is valid in the cycle after ren and holds until the next
// read (a hold register captures the macro output; the macro output is not relied
// on to hold). A read of the address written in the same cycle is a usage error
// and returns undefined data. An address >= DEPTH is a usage error. rdata is
// undefined until the first read; this wrapper has no reset.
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

    localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam integer NUM_MACROS = 3;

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

    // fakeregfile macro table: words, bits, footprint with a 2 um halo in 0.1 um2
    // (from the platform LEF sizes).
    function integer macro_depth;
        input integer sel;
        begin
            case (sel)
                0: macro_depth = 32;
                1: macro_depth = 64;
                default: macro_depth = 128;
            endcase
        end
    endfunction

    function integer macro_width;
        input integer sel;
        begin
            case (sel)
                0: macro_width = 46;
                default: macro_width = 64;
            endcase
        end
    endfunction

    function integer macro_footprint;
        input integer sel;
        begin
            case (sel)
                0: macro_footprint = 2097;
                1: macro_footprint = 3955;
                default: macro_footprint = 4647;
            endcase
        end
    endfunction

    // Tiling, area comparison and the derived sizes (N_BANKS, N_SLICES, USE_MACRO, ...).
    `include "fl_ram_tiling.vh"

    generate
        if (USE_MACRO == 1) begin : g_macro
            wire [      PAD_W-1:0] wdata_pad;
            wire [   M_ADDR_W-1:0] macro_waddr;
            wire [   M_ADDR_W-1:0] macro_raddr;
            wire [     BANK_W-1:0] wbank;
            wire [     BANK_W-1:0] rbank;
            // Padding columns of the last slice are written with zeros and never read.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [N_BANKS*PAD_W-1:0] bank_rd;
            /* verilator lint_on UNUSEDSIGNAL */
            wire [N_BANKS*WIDTH-1:0] bank_word_sel;
            reg  [      WIDTH-1:0] read_word;
            reg                    rd_pending_reg;
            reg  [     BANK_W-1:0] rd_bank_reg;
            reg  [      WIDTH-1:0] rd_hold_reg;
            integer                b;

            if (PAD_W > WIDTH) begin : g_pad
                assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
            end else begin : g_nopad
                assign wdata_pad = wdata;
            end

            if (ADDR_W > M_ADDR_W) begin : g_banked
                assign macro_waddr = waddr[M_ADDR_W-1:0];
                assign macro_raddr = raddr[M_ADDR_W-1:0];
                assign wbank       = waddr[ADDR_W-1:M_ADDR_W];
                assign rbank       = raddr[ADDR_W-1:M_ADDR_W];
            end else if (ADDR_W == M_ADDR_W) begin : g_exact
                assign macro_waddr = waddr;
                assign macro_raddr = raddr;
                assign wbank       = 1'b0;
                assign rbank       = 1'b0;
            end else begin : g_short
                assign macro_waddr = {{(M_ADDR_W - ADDR_W) {1'b0}}, waddr};
                assign macro_raddr = {{(M_ADDR_W - ADDR_W) {1'b0}}, raddr};
                assign wbank       = 1'b0;
                assign rbank       = 1'b0;
            end

            genvar gb;
            genvar gs;
            for (gb = 0; gb < N_BANKS; gb = gb + 1) begin : g_bank
                localparam [BANK_W-1:0] BANK_ID = gb;
                wire bank_wen;
                wire bank_ren;
                assign bank_wen = wen && (wbank == BANK_ID);
                assign bank_ren = ren && (rbank == BANK_ID);
                for (gs = 0; gs < N_SLICES; gs = gs + 1) begin : g_slice
                    fl_ram_1r1w_macro #(
                        .MACRO_DEPTH(M_DEPTH),
                        .MACRO_WIDTH(M_WIDTH)
                    ) u_ram (
                        .clk  (clk),
                        .wen  (bank_wen),
                        .waddr(macro_waddr),
                        .wdata(wdata_pad[gs*M_WIDTH+:M_WIDTH]),
                        .ren  (bank_ren),
                        .raddr(macro_raddr),
                        .rdata(bank_rd[gb*PAD_W+gs*M_WIDTH+:M_WIDTH])
                    );
                end
                // AND-OR read mux: a bank contributes only in the cycle after its read.
                assign bank_word_sel[gb*WIDTH+:WIDTH] =
            (rd_bank_reg == BANK_ID) ? bank_rd[gb*PAD_W+:WIDTH] : {WIDTH{1'b0}};
            end

            always @* begin
                read_word = {WIDTH{1'b0}};
                for (b = 0; b < N_BANKS; b = b + 1) begin
                    read_word = read_word | bank_word_sel[b*WIDTH+:WIDTH];
                end
            end

            always @(posedge clk) begin
                rd_pending_reg <= ren;
            end

            always @(posedge clk) begin
                if (ren) begin
                    rd_bank_reg <= rbank;
                end
            end

            always @(posedge clk) begin
                if (rd_pending_reg) begin
                    rd_hold_reg <= read_word;
                end
            end

            assign rdata = rd_pending_reg ? read_word : rd_hold_reg;

        end else begin : g_flops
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
        end
    endgenerate

endmodule
