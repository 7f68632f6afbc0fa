// fl_sched_chk: bound checker of the scheduler's power-manager interface (doc/units/sched.rst,
// "Interfaces" and "Maintenance"; doc/units/power.rst, "Rank low-power states"; architecture
// document: rank_block means no commands to the rank).
//
// The scheduler picks in stage 2 (cycle c - 1) what is on its command bus in c, so a command
// to rank r on the bus in c was picked while rank_block[r] had its value of c - 1. While it was
// high, the only commands to rank r are those of the power manager's own requests: the
// low-power command it requests (SRE, SRX, PDE, PDX) and the PREA that closes the rank's banks
// ahead of a requested SRE or PDE. Every other row command (ACT, PRE, REF, MRS, ZQCS, ZQCL) and
// every column command (RD, WR, fill RD) to the rank fails a_no_cmd_blocked. Independently of
// the block, a low-power command on the bus in c is the power manager's request: shown in the
// pick cycle c - 1 with the same type and rank (the row pick takes a power request in the cycle
// it is shown) and acknowledged by pwr_req_ready in c. The request mux need not show it in c.
// The rank of a command is the top bit of its bank field (always 0 with one rank).
module fl_sched_chk #(
    parameter integer BANK_W    = 5,
    parameter integer NUM_RANKS = 2
) (
    input wire                      clk,
    input wire                      rst,
    input wire [     NUM_RANKS-1:0] rank_block,
    input wire                      pwr_req_valid,
    input wire [`FL_ROW_TYPE_W-1:0] pwr_req_type,
    input wire [               0:0] pwr_req_rank,
    input wire                      pwr_req_ready,
    input wire                      cmd_col_valid,
    input wire [        BANK_W-1:0] cmd_col_bank,
    input wire                      cmd_row_valid,
    input wire [`FL_ROW_TYPE_W-1:0] cmd_row_type,
    input wire [        BANK_W-1:0] cmd_row_bank
);

    logic [     NUM_RANKS-1:0] block_prev;
    logic                      entry_prev;
    logic                      req_prev;
    logic [`FL_ROW_TYPE_W-1:0] req_type_prev;
    logic                      req_rank_prev;
    logic                      col_rank;
    logic                      row_rank;
    logic                      row_lp;

    assign col_rank = (NUM_RANKS > 1) ? cmd_col_bank[BANK_W-1] : 1'b0;
    assign row_rank = (NUM_RANKS > 1) ? cmd_row_bank[BANK_W-1] : 1'b0;
    assign row_lp   = (cmd_row_type == `FL_ROW_SRE) || (cmd_row_type == `FL_ROW_SRX) ||
                      (cmd_row_type == `FL_ROW_PDE) || (cmd_row_type == `FL_ROW_PDX);

    // Values of the pick cycle (c - 1) for the command on the bus in c.
    always_ff @(posedge clk) begin
        if (rst) begin
            block_prev      <= '0;
            entry_prev      <= 1'b0;
            req_rank_prev   <= 1'b0;
            req_prev        <= 1'b0;
            req_type_prev   <= '0;
        end else begin
            block_prev      <= rank_block;
            entry_prev      <= pwr_req_valid &&
                ((pwr_req_type == `FL_ROW_SRE) || (pwr_req_type == `FL_ROW_PDE));
            req_rank_prev   <= pwr_req_rank[0];
            req_prev        <= pwr_req_valid;
            req_type_prev   <= pwr_req_type;
        end
    end

    genvar r;
    generate
        for (r = 0; r < NUM_RANKS; r = r + 1) begin : g_rank
            wire col_here = cmd_col_valid && (col_rank == r);
            wire row_here = cmd_row_valid && (row_rank == r);
            wire prea_pwr = (cmd_row_type == `FL_ROW_PREA) && entry_prev &&
                (req_rank_prev == r);
            a_no_cmd_blocked :
            assert property (@(posedge clk) disable iff (rst)
                block_prev[r] |-> !col_here && !(row_here && !row_lp && !prea_pwr))
            else $error("fl_sched_chk: command to rank %0d picked while its rank_block was %s",
                        r, $sformatf("high (column %0d, row type %0d)", col_here,
                                     row_here ? cmd_row_type : 4'd0));
        end
    endgenerate

    a_lp_cmd_requested :
    assert property (@(posedge clk) disable iff (rst)
        cmd_row_valid && row_lp |-> pwr_req_ready && req_prev &&
            (req_type_prev == cmd_row_type) && (req_rank_prev == row_rank))
    else $error("fl_sched_chk: low-power command type %0d to rank %0d without its power request",
                cmd_row_type, row_rank);

endmodule

bind fl_sched fl_sched_chk #(
    .BANK_W   (BANK_W),
    .NUM_RANKS(NUM_RANKS)
) u_chk (.*);
