// Random-traffic check of the gate-level macro models (dv/gls/asap7_macros_gls.v): the ASAP7
// RAM wrapper (rtl/tech/asap7/fl_ram_sp.v or fl_ram_1r1w.v, tiled onto the macro models)
// against the generic RAM of rtl/common, compiled under the name fl_ref_ram_sp or
// fl_ref_ram_1r1w (dv/gls/check_macro_models.py renames a copy). Both are driven like flops
// (non-blocking at the rising edge). After every edge, wherever the reference's rdata is known
// the wrapper's must equal it bit for bit (X included); a 1R1W read of the word written at the
// same edge is undefined for both RAMs and is not compared until the next read.
// Prints the wrapper's tiling, then "PASS" or "FAIL" with the counts.
`timescale 1ns / 1ps
module fl_ram_models_tb;
    parameter integer KIND = 0;  // 0: fl_ram_sp, 1: fl_ram_1r1w
    parameter integer DEPTH = 64;
    parameter integer WIDTH = 21;
    parameter integer CYCLES = 3000;
    parameter integer SEED = 1;

    localparam integer ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    localparam integer POOL = 24;
    localparam integer CHUNKS = (WIDTH + 31) / 32;

    reg               clk;
    // One-port RAM
    reg               en;
    reg               we;
    reg  [ADDR_W-1:0] addr;
    // 1R1W RAM
    reg               wen;
    reg  [ADDR_W-1:0] waddr;
    reg               ren;
    reg  [ADDR_W-1:0] raddr;
    reg  [ WIDTH-1:0] wdata;
    wire [ WIDTH-1:0] rdata_dut;
    wire [ WIDTH-1:0] rdata_ref;

    reg  [ADDR_W-1:0] pool       [0:POOL-1];
    integer           seed;
    integer           cyc;
    integer           k;
    integer           errors;
    integer           compares;
    integer           reads;
    integer           collisions;
    reg               undefined;
    reg  [32*CHUNKS-1:0] rnd;

    generate
        if (KIND == 0) begin : g_sp
            fl_ram_sp #(
                .DEPTH(DEPTH),
                .WIDTH(WIDTH)
            ) u_dut (
                .clk  (clk),
                .en   (en),
                .we   (we),
                .addr (addr),
                .wdata(wdata),
                .rdata(rdata_dut)
            );
            fl_ref_ram_sp #(
                .DEPTH(DEPTH),
                .WIDTH(WIDTH)
            ) u_ref (
                .clk  (clk),
                .en   (en),
                .we   (we),
                .addr (addr),
                .wdata(wdata),
                .rdata(rdata_ref)
            );
            initial begin
                #1;
                $display("fl_ram_sp %0d x %0d: use_macro %0d, %0d x %0d macros of %0d x %0d",
                         DEPTH, WIDTH, u_dut.USE_MACRO, u_dut.N_BANKS, u_dut.N_SLICES,
                         u_dut.M_DEPTH, u_dut.M_WIDTH);
            end
        end else begin : g_1r1w
            fl_ram_1r1w #(
                .DEPTH(DEPTH),
                .WIDTH(WIDTH)
            ) u_dut (
                .clk  (clk),
                .wen  (wen),
                .waddr(waddr),
                .wdata(wdata),
                .ren  (ren),
                .raddr(raddr),
                .rdata(rdata_dut)
            );
            fl_ref_ram_1r1w #(
                .DEPTH(DEPTH),
                .WIDTH(WIDTH)
            ) u_ref (
                .clk  (clk),
                .wen  (wen),
                .waddr(waddr),
                .wdata(wdata),
                .ren  (ren),
                .raddr(raddr),
                .rdata(rdata_ref)
            );
            initial begin
                #1;
                $display("fl_ram_1r1w %0d x %0d: use_macro %0d, %0d x %0d macros of %0d x %0d",
                         DEPTH, WIDTH, u_dut.USE_MACRO, u_dut.N_BANKS, u_dut.N_SLICES,
                         u_dut.M_DEPTH, u_dut.M_WIDTH);
            end
        end
    endgenerate

    // Addresses: half from a pool (words written and read again), half anywhere.
    function [ADDR_W-1:0] pick;
        input integer r;
        begin
            if (r[0]) begin
                pick = pool[(r >> 1) & 15];
            end else begin
                pick = ((r >> 1) & 32'h7fff_ffff) % DEPTH;
            end
        end
    endfunction

    initial begin
        seed       = SEED;
        errors     = 0;
        compares   = 0;
        reads      = 0;
        collisions = 0;
        undefined  = 1'b1;
        clk        = 1'b0;
        en         = 1'b0;
        we         = 1'b0;
        wen        = 1'b0;
        ren        = 1'b0;
        addr       = {ADDR_W{1'b0}};
        waddr      = {ADDR_W{1'b0}};
        raddr      = {ADDR_W{1'b0}};
        wdata      = {WIDTH{1'b0}};
        pool[0]    = {ADDR_W{1'b0}};
        pool[1]    = DEPTH - 1;
        for (k = 2; k < POOL; k = k + 1) begin
            pool[k] = ($random(seed) & 32'h7fff_ffff) % DEPTH;
        end
        for (cyc = 0; cyc < CYCLES; cyc = cyc + 1) begin
            #5 clk = 1'b1;
            // Inputs change like flop outputs: non-blocking, at the edge.
            for (k = 0; k < CHUNKS; k = k + 1) begin
                rnd[32*k+:32] = $random(seed);
            end
            wdata <= rnd[WIDTH-1:0];
            k = $random(seed);
            en    <= (k & 3) != 0;
            we    <= k[2];
            wen   <= k[3] | k[4];
            ren   <= k[5] | k[6];
            addr  <= pick($random(seed));
            waddr <= pick($random(seed));
            raddr <= pick($random(seed));
            #5 clk = 1'b0;
            // rdata after the edge at cyc; it holds until the next read.
            if (cyc > 0) begin
                if ((^rdata_ref !== 1'bx) && !undefined) begin
                    compares = compares + 1;
                    if (rdata_dut !== rdata_ref) begin
                        errors = errors + 1;
                        if (errors <= 5) begin
                            $display("FAIL cycle %0d: rdata %h, expected %h", cyc, rdata_dut,
                                     rdata_ref);
                        end
                    end
                end
            end
            // The inputs applied at the next edge.
            if ((KIND == 0) ? (en && !we) : ren) begin
                reads     = reads + 1;
                undefined = (KIND == 1) && wen && (waddr == raddr);
                if (undefined) begin
                    collisions = collisions + 1;
                end
            end
        end
        if (compares < CYCLES / 4) begin
            errors = errors + 1;
            $display("FAIL: only %0d of %0d cycles compared", compares, CYCLES);
        end
        $display("%s: %0d cycles, %0d reads, %0d compared cycles, %0d collisions, %0d errors",
                 (errors == 0) ? "PASS" : "FAIL", CYCLES, reads, compares, collisions, errors);
        $finish;
    end

endmodule
