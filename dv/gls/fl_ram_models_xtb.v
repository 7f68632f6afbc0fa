// Directed check of the gate-level macro models (dv/gls/asap7_macros_gls.v) on one fakeram7
// (64x21) and one fakeregfile (32x46), with the expected values written from the macros'
// contract (the models' header): read data held when not read, no X from known inputs, and X
// exactly where an unknown enable, address, mask or clock edge may have changed a bit. The
// macros' clock is the testbench clock through three zero-delay buffers, and the last check
// changes the inputs in the same time step as the clock edge, before the buffered edge
// arrives: the macro must use the values from before the edge. Prints "PASS" or "FAIL".
`timescale 1ns / 1ps
module fl_ram_models_xtb;
    localparam integer SP_W = 21;
    localparam integer RF_W = 46;

    reg             clk;
    wire            clk_b1;
    wire            clk_b2;
    wire            mclk;
    // fakeram7_64x21
    reg             ce;
    reg             we;
    reg  [     5:0] addr;
    reg  [SP_W-1:0] wd;
    wire [SP_W-1:0] rd;
    // fakeregfile_32x46
    reg             ren;
    reg  [     4:0] raddr;
    reg             wen;
    reg  [     4:0] waddr;
    reg  [RF_W-1:0] wdata;
    reg  [RF_W-1:0] wmask;
    wire [RF_W-1:0] rdata;

    reg  [SP_W-1:0] sa      [0:7];
    reg  [RF_W-1:0] ra      [0:7];
    reg  [RF_W-1:0] exp_rf;
    reg  [SP_W-1:0] exp_sp;
    integer         errors;
    integer         checks;
    integer         i;

    buf b_clk1 (clk_b1, clk);
    buf b_clk2 (clk_b2, clk_b1);
    buf b_clk3 (mclk, clk_b2);

    fakeram7_64x21 u_sp (
        .clk    (mclk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wd),
        .rd_out (rd)
    );

    fakeregfile_32x46 u_rf (
        .rclk     (mclk),
        .ren_in   (ren),
        .raddr_in (raddr),
        .rdata_out(rdata),
        .wclk     (mclk),
        .wen_in   (wen),
        .waddr_in (waddr),
        .wdata_in (wdata),
        .wmask_in (wmask)
    );

    // Bit by bit: a where a and b are the same known value, X elsewhere.
    function [RF_W-1:0] either;
        input [RF_W-1:0] a;
        input [RF_W-1:0] b;
        integer n;
        begin
            for (n = 0; n < RF_W; n = n + 1) begin
                either[n] = ((a[n] === b[n]) && ((a[n] === 1'b0) || (a[n] === 1'b1))) ?
                    a[n] : 1'bx;
            end
        end
    endfunction

    task check_sp;
        input [8*24-1:0] what;
        input [SP_W-1:0] want;
        begin
            checks = checks + 1;
            if (rd !== want) begin
                errors = errors + 1;
                $display("FAIL fakeram7 %0s: rd_out %b, expected %b", what, rd, want);
            end
        end
    endtask

    task check_rf;
        input [8*24-1:0] what;
        input [RF_W-1:0] want;
        begin
            checks = checks + 1;
            if (rdata !== want) begin
                errors = errors + 1;
                $display("FAIL fakeregfile %0s: rdata_out %b, expected %b", what, rdata, want);
            end
        end
    endtask

    // One clock cycle; inputs are set before it, at the falling edge.
    task cycle;
        begin
            #5 clk = 1'b1;
            #5 clk = 1'b0;
        end
    endtask

    task sp_op;
        input c;
        input w;
        input [5:0] a;
        input [SP_W-1:0] d;
        begin
            ce   = c;
            we   = w;
            addr = a;
            wd   = d;
            cycle;
            ce = 1'b0;
        end
    endtask

    task rf_op;
        input w;
        input [4:0] wa;
        input [RF_W-1:0] d;
        input [RF_W-1:0] m;
        input r;
        input [4:0] ra_in;
        begin
            wen   = w;
            waddr = wa;
            wdata = d;
            wmask = m;
            ren   = r;
            raddr = ra_in;
            cycle;
            wen = 1'b0;
            ren = 1'b0;
        end
    endtask

    localparam [RF_W-1:0] ALL = {RF_W{1'b1}};

    initial begin
        errors = 0;
        checks = 0;
        clk    = 1'b0;
        ce     = 1'b0;
        we     = 1'b0;
        addr   = 6'd0;
        wd     = {SP_W{1'b0}};
        ren    = 1'b0;
        wen    = 1'b0;
        raddr  = 5'd0;
        waddr  = 5'd0;
        wdata  = {RF_W{1'b0}};
        wmask  = ALL;
        for (i = 0; i < 8; i = i + 1) begin
            sa[i] = $random;
            ra[i] = {$random, $random};
        end
        cycle;

        // ---- fakeram7: known inputs
        for (i = 0; i < 4; i = i + 1) begin
            sp_op(1'b1, 1'b1, i, sa[i]);
        end
        sp_op(1'b1, 1'b0, 6'd2, {SP_W{1'bx}});
        check_sp("read", sa[2]);
        ce = 1'b0;
        we = 1'bx;
        addr = 6'bxxxxxx;
        wd = {SP_W{1'bx}};
        cycle;
        check_sp("hold, ce low", sa[2]);
        sp_op(1'b1, 1'b1, 6'd1, sa[5]);
        check_sp("hold over a write", sa[2]);
        sp_op(1'b1, 1'b0, 6'd1, 0);
        check_sp("read after write", sa[5]);
        // ---- fakeram7: unknown controls
        sp_op(1'bx, 1'b0, 6'd3, 0);
        check_sp("read, ce X", either(sa[5], sa[3]));
        sp_op(1'b1, 1'b0, 6'd3, 0);
        check_sp("ce X read wrote nothing", sa[3]);
        sp_op(1'b1, 1'bx, 6'd0, sa[6]);
        check_sp("we X: read or hold", either(sa[3], sa[0]));
        sp_op(1'b1, 1'b0, 6'd0, 0);
        check_sp("we X: written or not", either(sa[0], sa[6]));
        sp_op(1'b1, 1'b1, 6'b00001x, sa[7]);
        sp_op(1'b1, 1'b0, 6'd2, 0);
        check_sp("addr X write, word 2", either(sa[2], sa[7]));
        sp_op(1'b1, 1'b0, 6'd3, 0);
        check_sp("addr X write, word 3", either(sa[3], sa[7]));
        sp_op(1'b1, 1'b0, 6'd1, 0);
        check_sp("addr X write, word 1", sa[5]);
        sp_op(1'b1, 1'b0, 6'b00000x, 0);
        check_sp("addr X read", either(either(sa[6], sa[0]), sa[5]));
        sp_op(1'b1, 1'b1, 6'd0, sa[4]);
        sp_op(1'b1, 1'b0, 6'd0, 0);
        check_sp("known write clears X", sa[4]);
        // A clock change that may be an edge (0 to X to 0): enables count as X.
        ce = 1'b1;
        we = 1'b1;
        addr = 6'd9;
        wd = sa[1];
        #5 clk = 1'bx;
        #5 clk = 1'b0;
        sp_op(1'b1, 1'b0, 6'd9, 0);
        check_sp("X clock, unwritten word", {SP_W{1'bx}});
        sp_op(1'b1, 1'b1, 6'd9, sa[2]);
        ce = 1'b1;
        we = 1'b1;
        addr = 6'd9;
        wd = sa[3];
        #5 clk = 1'bx;
        #5 clk = 1'b0;
        sp_op(1'b1, 1'b0, 6'd9, 0);
        check_sp("X clock write", either(sa[2], sa[3]));

        // ---- fakeregfile: known inputs
        for (i = 0; i < 4; i = i + 1) begin
            rf_op(1'b1, i, ra[i], ALL, 1'b0, 5'd0);
        end
        rf_op(1'b0, 5'd0, 0, ALL, 1'b1, 5'd2);
        check_rf("read", ra[2]);
        wen = 1'b0;
        ren = 1'b0;
        raddr = 5'bxxxxx;
        waddr = 5'bxxxxx;
        cycle;
        check_rf("hold, ren low", ra[2]);
        rf_op(1'b1, 5'd1, ra[5], {{(RF_W - 16) {1'b0}}, 16'hffff}, 1'b0, 5'd0);
        rf_op(1'b0, 5'd0, 0, ALL, 1'b1, 5'd1);
        check_rf("mask", {ra[1][RF_W-1:16], ra[5][15:0]});
        // Read and write of one word at one edge: X where the write changes the word.
        rf_op(1'b1, 5'd2, ra[6], ALL, 1'b1, 5'd2);
        check_rf("read during write", either(ra[2], ra[6]));
        rf_op(1'b1, 5'd3, ra[6], ALL, 1'b1, 5'd2);
        check_rf("read of another word", ra[6]);
        // ---- fakeregfile: unknown controls
        rf_op(1'b0, 5'd0, 0, ALL, 1'bx, 5'd0);
        check_rf("ren X", either(ra[6], ra[0]));
        rf_op(1'bx, 5'd0, ra[7], ALL, 1'b1, 5'd3);
        check_rf("wen X, other word", ra[6]);
        rf_op(1'b0, 5'd0, 0, ALL, 1'b1, 5'd0);
        check_rf("wen X", either(ra[0], ra[7]));
        // Word 3 holds ra[6]; mask bit 21 is 1, bit 20 X, the others 0.
        exp_rf = ra[6];
        exp_rf[21] = ra[4][21];
        exp_rf[20] = (ra[6][20] === ra[4][20]) ? ra[6][20] : 1'bx;
        rf_op(1'b1, 5'd3, ra[4], {{(RF_W - 22) {1'b0}}, 2'b1x, 20'h0}, 1'b0, 5'd0);
        rf_op(1'b0, 5'd0, 0, ALL, 1'b1, 5'd3);
        check_rf("mask bit X", exp_rf);
        rf_op(1'b1, 5'b0001x, ra[5], ALL, 1'b0, 5'd0);
        rf_op(1'b0, 5'd0, 0, ALL, 1'b1, 5'd2);
        check_rf("waddr X, word 2", either(ra[6], ra[5]));
        rf_op(1'b0, 5'd0, 0, ALL, 1'b1, 5'd1);
        check_rf("waddr X, word 1", {ra[1][RF_W-1:16], ra[5][15:0]});
        rf_op(1'b1, 5'd4, ra[1], ALL, 1'b0, 5'd0);
        rf_op(1'b1, 5'd5, ra[2], ALL, 1'b0, 5'd0);
        rf_op(1'b0, 5'd0, 0, ALL, 1'b1, 5'b0010x);
        check_rf("raddr X", either(ra[1], ra[2]));
        rf_op(1'b1, 5'd4, ra[0], ALL, 1'b1, 5'd5);
        rf_op(1'b0, 5'd0, 0, ALL, 1'b1, 5'd4);
        check_rf("known write clears X", ra[0]);
        wen = 1'b1;
        waddr = 5'd5;
        wdata = ra[3];
        #5 clk = 1'bx;
        #5 clk = 1'b0;
        wen = 1'b0;
        rf_op(1'b0, 5'd0, 0, ALL, 1'b1, 5'd5);
        check_rf("X clock write", either(ra[2], ra[3]));

        // ---- Inputs that change at the edge itself, before the buffered clock arrives.
        sp_op(1'b1, 1'b1, 6'd20, sa[0]);
        sp_op(1'b1, 1'b1, 6'd21, sa[1]);
        rf_op(1'b1, 5'd20, ra[0], ALL, 1'b0, 5'd0);
        rf_op(1'b1, 5'd21, ra[1], ALL, 1'b0, 5'd0);
        ce = 1'b1;
        we = 1'b0;
        addr = 6'd20;
        ren = 1'b1;
        raddr = 5'd20;
        wen = 1'b0;
        #5 clk = 1'b1;
        addr = 6'd21;
        raddr = 5'd21;
        ce = 1'b0;
        ren = 1'b0;
        #5 clk = 1'b0;
        check_sp("inputs before the edge", sa[0]);
        check_rf("inputs before the edge", ra[0]);

        $display("%s: %0d checks, %0d errors", (errors == 0) ? "PASS" : "FAIL", checks, errors);
        $finish;
    end

endmodule
