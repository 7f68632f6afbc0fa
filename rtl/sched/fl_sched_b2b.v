`include "fl_defs.vh"

// fl_sched_b2b: back-to-back rules of a column command against the column command on the bus.
// The offsets are coded once from the timing set (tCCD_S, tCCD_L, BL/2 + tRTRS) as
// code = clamp(distance + 4 - offset, 0, 8): a column command that follows the bus command by
// 'offset' DRAM clocks (8: two cycles, 4: one cycle) needs phase >= bus phase + code - 4; code 8
// is never. Two cycles apart (tb_*, stage 1 prepares a command for t + 2): same bank group,
// other bank group, other rank (fl_sched_queue). One cycle apart (ob_*, stage 2 picks against
// the bus of the cycle before the issue): other bank group and other rank, with the earliest
// phase (fl_sched_colq, which allows one cycle apart only the same direction and never the same
// bank group of the same rank).
// Latency: the codes are registered (the timing set changes only during initialization or
// self-refresh); the flags are combinational from the bus phase of the current cycle.
// Handshakes: none.
module fl_sched_b2b (
    input  wire                   clk,
    // ---------------------------------------------------------------- configuration
    // Only tCCD_S, tCCD_L and tRTRS are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `FL_TM_W-1:0] cfg_timing,
    /* verilator lint_on UNUSEDSIGNAL */
    // ---------------------------------------------------------------- command bus now
    input  wire [`FL_PHASE_W-1:0] bus_col_phase,
    // ---------------------------------------------------------------- back-to-back flags
    output wire [            2:0] tb_ok,     // two cycles: {other rank, other BG, same BG}
    output wire [            1:0] ob_ok,     // one cycle: {other rank, other BG}
    output wire [2*`FL_PHASE_W-1:0] ob_ph    // one cycle: earliest phase, same order
);

    localparam integer PH_W = `FL_PHASE_W;
    localparam integer FW = `FL_TM_FW;
    localparam integer OFF_W = 4;  // back-to-back offset code, 0..8

    // ------------------------------------------------------------------ offset codes
    function [OFF_W-1:0] off_code;
        input [FW+1:0] distance;
        input [FW+1:0] offset;
        begin
            if (distance + 18'd4 <= offset) begin
                off_code = 4'd0;
            end else if (distance + 18'd4 - offset >= 18'd8) begin
                off_code = 4'd8;
            end else begin
                off_code = distance[3:0] + 4'd4 - offset[3:0];
            end
        end
    endfunction

    wire [FW+1:0] t_ccd_s = {2'b00, cfg_timing[`FL_TM(`FL_T_CCD_S)]};
    wire [FW+1:0] t_ccd_l = {2'b00, cfg_timing[`FL_TM(`FL_T_CCD_L)]};
    wire [FW+1:0] t_rank = {2'b00, cfg_timing[`FL_TM(`FL_T_RTRS)]} + `FL_BL_HALF;

    reg [OFF_W-1:0] tb_sbg_reg;
    reg [OFF_W-1:0] tb_obg_reg;
    reg [OFF_W-1:0] tb_ork_reg;
    reg [OFF_W-1:0] ob_obg_reg;
    reg [OFF_W-1:0] ob_ork_reg;
    always @(posedge clk) begin
        tb_sbg_reg <= off_code(t_ccd_l, 18'd8);
        tb_obg_reg <= off_code(t_ccd_s, 18'd8);
        tb_ork_reg <= off_code(t_rank, 18'd8);
        ob_obg_reg <= off_code(t_ccd_s, 18'd4);
        ob_ork_reg <= off_code(t_rank, 18'd4);
    end

    // ------------------------------------------------------------------ checks
    // Allowed (sum <= 7) and earliest phase (sum - 4, at least 0) for bus phase + code.
    function [PH_W:0] b2b;
        input [PH_W-1:0] phase;
        input [OFF_W-1:0] code;
        reg [OFF_W:0] sum;
        begin
            sum = {3'b000, phase} + {1'b0, code};
            b2b[PH_W] = sum <= 5'd7;
            b2b[PH_W-1:0] = (sum < 5'd4) ? {PH_W{1'b0}} : sum[PH_W-1:0];
        end
    endfunction

    wire [PH_W:0] tb_sbg = b2b(bus_col_phase, tb_sbg_reg);
    wire [PH_W:0] tb_obg = b2b(bus_col_phase, tb_obg_reg);
    wire [PH_W:0] tb_ork = b2b(bus_col_phase, tb_ork_reg);
    wire [PH_W:0] ob_obg = b2b(bus_col_phase, ob_obg_reg);
    wire [PH_W:0] ob_ork = b2b(bus_col_phase, ob_ork_reg);
    assign tb_ok = {tb_ork[PH_W], tb_obg[PH_W], tb_sbg[PH_W]};
    assign ob_ok = {ob_ork[PH_W], ob_obg[PH_W]};
    assign ob_ph = {ob_ork[PH_W-1:0], ob_obg[PH_W-1:0]};

endmodule
