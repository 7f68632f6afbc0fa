// fl_regs_stat: performance counters and ECC error log of the register file.
// Counters count one-cycle event pulses from the units; a snapshot request copies every
// counter into its read register in the same cycle, so software reads a consistent set.
// ECC counters saturate; the last error's address and syndrome are kept until the next error.
// Latency: an event is counted in the cycle after its pulse; a snapshot is visible to the next
// register read. Handshakes: none (pulses and levels).
module fl_regs_stat #(
    parameter integer BANK_W = 5,
    parameter integer ROW_W  = 16,
    parameter integer COL_W  = 10
) (
    input  wire              clk,
    input  wire              rst,
    // control from the register decode
    input  wire              perf_snapshot,
    input  wire              perf_clear,
    input  wire              ce_clear,
    input  wire              ue_clear,
    input  wire              poison_clear,
    // event pulses
    input  wire              ev_rd_data,
    input  wire              ev_wr_data,
    input  wire              ev_row_hit,
    input  wire              ev_row_miss,
    input  wire              ev_refresh,
    input  wire              ecc_ev_cerr,
    input  wire              ecc_ev_uerr,
    input  wire [BANK_W-1:0] ecc_ev_bank,
    input  wire [ROW_W-1:0]  ecc_ev_row,
    input  wire [COL_W-1:0]  ecc_ev_col,
    input  wire [7:0]        ecc_ev_syndrome,
    input  wire              wb_poison_ev,
    // read values
    output wire [32*6-1:0]   perf_snap,       // CYCLES, RD_LINES, WR_LINES, HITS, MISSES, REFS
    output reg  [31:0]       ecc_ce_cnt_reg,
    output reg  [31:0]       ecc_ue_cnt_reg,
    output reg  [31:0]       ecc_addr_reg,
    output reg  [8:0]        ecc_synd_reg,
    output reg  [31:0]       poison_cnt_reg
);

    localparam integer NCNT = 6;
    localparam integer CNT_CYCLES = 0;
    localparam integer CNT_RD = 1;
    localparam integer CNT_WR = 2;
    localparam integer CNT_HIT = 3;
    localparam integer CNT_MISS = 4;
    localparam integer CNT_REF = 5;

    wire [NCNT-1:0] cnt_inc;
    assign cnt_inc[CNT_CYCLES] = 1'b1;
    assign cnt_inc[CNT_RD]     = ev_rd_data;
    assign cnt_inc[CNT_WR]     = ev_wr_data;
    assign cnt_inc[CNT_HIT]    = ev_row_hit;
    assign cnt_inc[CNT_MISS]   = ev_row_miss;
    assign cnt_inc[CNT_REF]    = ev_refresh;

    reg [31:0] cnt_reg  [0:NCNT-1];
    reg [31:0] snap_reg [0:NCNT-1];

    genvar gi;
    generate
        for (gi = 0; gi < NCNT; gi = gi + 1) begin : g_cnt
            always @(posedge clk) begin
                if (rst || perf_clear) begin
                    cnt_reg[gi] <= 32'd0;
                end else if (cnt_inc[gi]) begin
                    cnt_reg[gi] <= cnt_reg[gi] + 32'd1;
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    snap_reg[gi] <= 32'd0;
                end else if (perf_snapshot) begin
                    snap_reg[gi] <= cnt_reg[gi];
                end
            end

            assign perf_snap[gi*32+:32] = snap_reg[gi];
        end
    endgenerate

    // ECC log: counters saturate at all ones; a clear wins over a same-cycle event.
    always @(posedge clk) begin
        if (rst || ce_clear) begin
            ecc_ce_cnt_reg <= 32'd0;
        end else if (ecc_ev_cerr && ecc_ce_cnt_reg != 32'hFFFF_FFFF) begin
            ecc_ce_cnt_reg <= ecc_ce_cnt_reg + 32'd1;
        end
    end

    always @(posedge clk) begin
        if (rst || ue_clear) begin
            ecc_ue_cnt_reg <= 32'd0;
        end else if (ecc_ev_uerr && ecc_ue_cnt_reg != 32'hFFFF_FFFF) begin
            ecc_ue_cnt_reg <= ecc_ue_cnt_reg + 32'd1;
        end
    end

    always @(posedge clk) begin
        if (rst || poison_clear) begin
            poison_cnt_reg <= 32'd0;
        end else if (wb_poison_ev && poison_cnt_reg != 32'hFFFF_FFFF) begin
            poison_cnt_reg <= poison_cnt_reg + 32'd1;
        end
    end

    // Last error: {row, column, bank} and the syndrome with the uncorrectable flag. An
    // uncorrectable error is logged over a corrected one in the same cycle.
    always @(posedge clk) begin
        if (rst) begin
            ecc_addr_reg <= 32'd0;
            ecc_synd_reg <= 9'd0;
        end else if (ecc_ev_cerr || ecc_ev_uerr) begin
            ecc_addr_reg <= {ecc_ev_row, ecc_ev_col, {(16 - COL_W - BANK_W){1'b0}}, ecc_ev_bank};
            ecc_synd_reg <= {ecc_ev_uerr, ecc_ev_syndrome};
        end
    end

    initial begin
        if (ROW_W != 16 || COL_W + BANK_W > 16) begin
            $error("fl_regs_stat: ECC_ADDR layout needs ROW_W 16 and COL_W + BANK_W <= 16 (%m)");
            $finish;
        end
    end

endmodule
