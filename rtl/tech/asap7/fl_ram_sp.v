// fl_ram_sp: single-port synchronous RAM, ASAP7 version (same ports and behaviour
// as rtl/common/fl_ram_sp.v).
//
// Flops or fakeram7 macros, whichever is smaller, chosen at elaboration: the macro
// tiling of the smallest footprint (area with halo plus a fixed cost per macro; N_BANKS
// banks in depth by N_SLICES slices in width, only the addressed bank enabled) against
// the flop array (flop and multiplexer area per bit); arrays above FLOP_MAX_BITS bits
// always take macros (the flow keeps no larger array in flops).
// Latency: rdata is valid in the cycle after en && !we. The macro output is not
// relied on to hold: a hold register captures it and rdata selects the macro
// output only in the cycle after a read, so rdata holds until the next read and
// a write never changes rdata. An address >= DEPTH is a usage error (write
// dropped or sent to unused rows, read data undefined). rdata is undefined until
// the first read; this wrapper has no reset (the read-pending flag is not reset).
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

    localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam integer NUM_MACROS = 9;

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

    // fakeram7 macro table: words, bits, footprint with a 2 um halo in 0.1 um2
    // (from the platform LEF sizes).
    function integer macro_depth;
        input integer sel;
        begin
            case (sel)
                0: macro_depth = 64;
                1: macro_depth = 64;
                2: macro_depth = 64;
                3: macro_depth = 64;
                4: macro_depth = 128;
                5: macro_depth = 256;
                6: macro_depth = 256;
                7: macro_depth = 256;
                default: macro_depth = 2048;
            endcase
        end
    endfunction

    function integer macro_width;
        input integer sel;
        begin
            case (sel)
                0: macro_width = 21;
                1: macro_width = 25;
                2: macro_width = 28;
                3: macro_width = 256;
                4: macro_width = 64;
                5: macro_width = 32;
                6: macro_width = 34;
                7: macro_width = 256;
                default: macro_width = 39;
            endcase
        end
    endfunction

    function integer macro_footprint;
        input integer sel;
        begin
            case (sel)
                0: macro_footprint = 1446;
                1: macro_footprint = 1711;
                2: macro_footprint = 1863;
                3: macro_footprint = 18923;
                4: macro_footprint = 5304;
                5: macro_footprint = 5686;
                6: macro_footprint = 5948;
                7: macro_footprint = 32780;
                default: macro_footprint = 41507;
            endcase
        end
    endfunction

    // Tiling, area comparison and the derived sizes (N_BANKS, N_SLICES, USE_MACRO, ...).
    `include "fl_ram_tiling.vh"

    generate
        if (USE_MACRO == 1) begin : g_macro
            wire [      PAD_W-1:0] wdata_pad;
            wire [   M_ADDR_W-1:0] macro_addr;
            wire [     BANK_W-1:0] bank;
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
                assign macro_addr = addr[M_ADDR_W-1:0];
                assign bank       = addr[ADDR_W-1:M_ADDR_W];
            end else if (ADDR_W == M_ADDR_W) begin : g_exact
                assign macro_addr = addr;
                assign bank       = 1'b0;
            end else begin : g_short
                assign macro_addr = {{(M_ADDR_W - ADDR_W) {1'b0}}, addr};
                assign bank       = 1'b0;
            end

            genvar gb;
            genvar gs;
            for (gb = 0; gb < N_BANKS; gb = gb + 1) begin : g_bank
                localparam [BANK_W-1:0] BANK_ID = gb;
                wire bank_ce;
                assign bank_ce = en && (bank == BANK_ID);
                for (gs = 0; gs < N_SLICES; gs = gs + 1) begin : g_slice
                    fl_ram_sp_macro #(
                        .MACRO_DEPTH(M_DEPTH),
                        .MACRO_WIDTH(M_WIDTH)
                    ) u_ram (
                        .clk (clk),
                        .ce  (bank_ce),
                        .we  (we),
                        .addr(macro_addr),
                        .wd  (wdata_pad[gs*M_WIDTH+:M_WIDTH]),
                        .rd  (bank_rd[gb*PAD_W+gs*M_WIDTH+:M_WIDTH])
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
                rd_pending_reg <= en && !we;
            end

            always @(posedge clk) begin
                if (en && !we) begin
                    rd_bank_reg <= bank;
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
        end
    endgenerate

endmodule
