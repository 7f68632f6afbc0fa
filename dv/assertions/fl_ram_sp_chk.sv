// fl_ram_sp_chk: bound checker for fl_ram_sp (generic and technology versions).
//
// Usage: addr < DEPTH on every access. Behaviour against a reference array:
// in the cycle after a read, rdata is the last value written to that address
// (checked once the address has been written since time zero); without a read,
// rdata holds (writes never change it).
// Checker state with no reset input starts from declaration initial values
// (simulation only).
/* verilator lint_off PROCASSINIT */
module fl_ram_sp_chk #(
    parameter integer DEPTH = 64,
    parameter integer WIDTH = 32
) (
    input wire                                         clk,
    input wire                                         en,
    input wire                                         we,
    input wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] addr,
    input wire [                            WIDTH-1:0] wdata,
    input wire [                            WIDTH-1:0] rdata
);

    logic [WIDTH-1:0] model_mem [DEPTH];
    logic             model_written [DEPTH];
    logic [WIDTH-1:0] exp_rdata;
    logic             exp_check = 1'b0;
    logic             started = 1'b0;
    logic             rd;

    initial begin
        for (int i = 0; i < DEPTH; i++) begin
            model_written[i] = 1'b0;
        end
    end

    assign rd = en && !we;

    always @(posedge clk) begin
        started <= 1'b1;
        if (en && we && (int'(addr) < DEPTH)) begin
            model_mem[addr]     <= wdata;
            model_written[addr] <= 1'b1;
        end
        if (rd) begin
            exp_check <= (int'(addr) < DEPTH) && model_written[addr];
            exp_rdata <= model_mem[addr];
        end
    end

    a_addr_range :
    assert property (@(posedge clk) en |-> int'(addr) < DEPTH)
    else $error("fl_ram_sp_chk: address %0d out of range", addr);
    a_rdata_hold :
    assert property (@(posedge clk) started && !rd |=> $stable(rdata))
    else $error("fl_ram_sp_chk: rdata changed without a read");
    a_rdata_value :
    assert property (@(posedge clk) rd |=> !exp_check || (rdata == exp_rdata))
    else $error("fl_ram_sp_chk: rdata %h, expected %h", rdata, exp_rdata);

endmodule
/* verilator lint_on PROCASSINIT */
