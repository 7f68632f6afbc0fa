// fl_ram_1r1w_chk: bound checker for fl_ram_1r1w (generic and technology
// versions).
//
// Usage: no read of the address written in the same cycle; addresses < DEPTH.
// Behaviour against a reference array: in the cycle after a read, rdata is the
// last value written to that address (checked once the address has been
// written); without a read, rdata holds.
// Checker state with no reset input starts from declaration initial values
// (simulation only).
/* verilator lint_off PROCASSINIT */
module fl_ram_1r1w_chk #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input wire                                         clk,
    input wire                                         wen,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] waddr,
    input wire [                            WIDTH-1:0] wdata,
    input wire                                         ren,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] raddr,
    input wire [                            WIDTH-1:0] rdata
);

    logic [WIDTH-1:0] model_mem [DEPTH];
    logic             model_written [DEPTH];
    logic [WIDTH-1:0] exp_rdata;
    logic             exp_check = 1'b0;
    logic             started = 1'b0;

    initial begin
        for (int i = 0; i < DEPTH; i++) begin
            model_written[i] = 1'b0;
        end
    end

    always @(posedge clk) begin
        started <= 1'b1;
        if (wen && (int'(waddr) < DEPTH)) begin
            model_mem[waddr]     <= wdata;
            model_written[waddr] <= 1'b1;
        end
        if (ren) begin
            exp_check <= (int'(raddr) < DEPTH) && model_written[raddr];
            exp_rdata <= model_mem[raddr];
        end
    end

    a_no_same_addr :
    assert property (@(posedge clk) wen && ren |-> waddr != raddr)
    else $error("fl_ram_1r1w_chk: read and write of address %0d in one cycle", raddr);
    a_waddr_range :
    assert property (@(posedge clk) wen |-> int'(waddr) < DEPTH)
    else $error("fl_ram_1r1w_chk: write address %0d out of range", waddr);
    a_raddr_range :
    assert property (@(posedge clk) ren |-> int'(raddr) < DEPTH)
    else $error("fl_ram_1r1w_chk: read address %0d out of range", raddr);
    a_rdata_hold :
    assert property (@(posedge clk) started && !ren |=> $stable(rdata))
    else $error("fl_ram_1r1w_chk: rdata changed without a read");
    a_rdata_value :
    assert property (@(posedge clk) ren |=> !exp_check || (rdata == exp_rdata))
    else $error("fl_ram_1r1w_chk: rdata %h, expected %h", rdata, exp_rdata);

endmodule
/* verilator lint_on PROCASSINIT */
