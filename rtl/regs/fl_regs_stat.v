// fl_regs_stat: performance counters and ECC error log of the register file.
// Counters count one-cycle event pulses from the units; a snapshot request copies every
// counter into its read register in the same cycle, so software reads a consistent set.
// ECC counters saturate. ECC logs: the first uncorrectable error (kept until cleared; a later
// one sets its overflow flag) and the last corrected error (each overwrites the previous one
// and sets the overflow flag if the previous one was not cleared), each with row, column,
// bank and syndrome; ECC_ADDR/ECC_SYND show the uncorrectable log if valid, else the other.
// Latency: an event is counted in the cycle after its pulse; a snapshot is visible to the next
// register read; the read word of the access (ECC_*, PERF_*) is combinational.
// Handshakes: none (pulses and levels).
module fl_regs_stat #(
    parameter integer BANK_W = 5,
    parameter integer ROW_W  = 16,
    parameter integer COL_W  = 10
) (
    input  wire              clk,             // CYCLES counter
    input  wire              perf_clk,        // other counters, snapshot: accesses, events
    input  wire              ecc_clk,         // ECC counters and logs: accesses, ECC events
    input  wire              rst,
    // register access
    input  wire [11:0]       reg_addr,
    input  wire              reg_wr,          // accepted write at reg_addr
    /* verilator lint_off UNUSEDSIGNAL */
    // PERF_CTRL has two bits (snapshot, clear) in byte 0: the rest of the word is not used.
    input  wire [31:0]       reg_wdata,
    input  wire [31:0]       reg_wmask,       // byte strobes as a bit mask
    /* verilator lint_on UNUSEDSIGNAL */
    output reg               dec_rw,          // reg_addr is PERF_CTRL
    output reg               dec_ro,          // reg_addr is a counter or log register here
    output reg  [31:0]       rdata,
    output wire              perf_clear,      // PERF_CTRL.clear written
    // clears from IRQ_RAW writes (fl_regs_irq)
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
    input  wire              wb_poison_ev
);

    localparam [11:0] A_ECC_CE = 12'h210;
    localparam [11:0] A_ECC_UE = 12'h214;
    localparam [11:0] A_ECC_ADDR = 12'h218;
    localparam [11:0] A_ECC_SYND = 12'h21C;
    localparam [11:0] A_POISON = 12'h220;
    localparam [11:0] A_ECC_LOG = 12'h224;  // 6 words: UE_ROW, UE_LOC, UE_SYND, CE_ROW, ..
    localparam [11:0] A_PERF_CTRL = 12'h280;
    localparam [11:0] A_PERF_BASE = 12'h284;  // 6 words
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

    reg [31:0] snap_reg [0:NCNT-1];
    reg [31:0] ecc_ce_cnt_reg;
    reg [31:0] ecc_ue_cnt_reg;
    reg [31:0] poison_cnt_reg;
    wire [32*6-1:0] perf_snap;  // CYCLES, RD_LINES, WR_LINES, HITS, MISSES, REFS

    // ------------------------------------------------------------------ decode
    wire       in_perf       = reg_addr >= A_PERF_BASE && reg_addr < A_PERF_BASE + 12'd24;
    wire       in_ecc_log    = reg_addr >= A_ECC_LOG && reg_addr < A_ECC_LOG + 12'd24;
    // Word of a window: (address - base) / 4 = address[4:2] - 1 for both bases.
    wire [2:0] win_idx       = reg_addr[4:2] - 3'd1;
    wire       perf_wr       = reg_wr && reg_addr == A_PERF_CTRL;
    wire       perf_snapshot = perf_wr && reg_wdata[0] && reg_wmask[0];
    assign perf_clear = perf_wr && reg_wdata[1] && reg_wmask[0];

    always @* begin
        case (reg_addr)
            A_PERF_CTRL: begin
                dec_rw = 1'b1;
                dec_ro = 1'b0;
            end
            A_ECC_CE, A_ECC_UE, A_ECC_ADDR, A_ECC_SYND, A_POISON: begin
                dec_rw = 1'b0;
                dec_ro = 1'b1;
            end
            default: begin
                dec_rw = 1'b0;
                dec_ro = in_perf || in_ecc_log;
            end
        endcase
    end

    genvar gi;
    generate
        for (gi = 0; gi < NCNT; gi = gi + 1) begin : g_cnt
            // CYCLES counts every cycle: the free clock; the others count events.
            reg  [31:0] cnt_reg;
            wire        cnt_clk;
            if (gi == CNT_CYCLES) begin : g_free
                assign cnt_clk = clk;
            end else begin : g_gated
                assign cnt_clk = perf_clk;
            end

            always @(posedge cnt_clk) begin
                if (rst || perf_clear) begin
                    cnt_reg <= 32'd0;
                end else if (cnt_inc[gi]) begin
                    cnt_reg <= cnt_reg + 32'd1;
                end
            end

            always @(posedge perf_clk) begin
                if (rst) begin
                    snap_reg[gi] <= 32'd0;
                end else if (perf_snapshot) begin
                    snap_reg[gi] <= cnt_reg;
                end
            end

            assign perf_snap[gi*32+:32] = snap_reg[gi];
        end
    endgenerate

    // ECC log: counters saturate at all ones; a clear wins over a same-cycle event.
    always @(posedge ecc_clk) begin
        if (rst || ce_clear) begin
            ecc_ce_cnt_reg <= 32'd0;
        end else if (ecc_ev_cerr && ecc_ce_cnt_reg != 32'hFFFF_FFFF) begin
            ecc_ce_cnt_reg <= ecc_ce_cnt_reg + 32'd1;
        end
    end

    always @(posedge ecc_clk) begin
        if (rst || ue_clear) begin
            ecc_ue_cnt_reg <= 32'd0;
        end else if (ecc_ev_uerr && ecc_ue_cnt_reg != 32'hFFFF_FFFF) begin
            ecc_ue_cnt_reg <= ecc_ue_cnt_reg + 32'd1;
        end
    end

    always @(posedge ecc_clk) begin
        if (rst || poison_clear) begin
            poison_cnt_reg <= 32'd0;
        end else if (wb_poison_ev && poison_cnt_reg != 32'hFFFF_FFFF) begin
            poison_cnt_reg <= poison_cnt_reg + 32'd1;
        end
    end

    // ECC logs. An uncorrectable error is logged over a corrected one in the same cycle (one
    // address per event).
    localparam integer LOG_COL_W = 10;  // ECC_*_LOC column field
    localparam integer LOG_BANK_W = 6;  // ECC_*_LOC bank field
    wire        ue_valid;
    wire [31:0] ue_row_word;
    wire [31:0] ue_loc_word;
    wire [31:0] ue_synd_word;
    wire [31:0] ce_row_word;
    wire [31:0] ce_loc_word;
    wire [31:0] ce_synd_word;

    fl_regs_ecc_log #(
        .ROW_W      (ROW_W),
        .COL_W      (COL_W),
        .BANK_W     (BANK_W),
        .KEEP_FIRST (1)
    ) u_ue_log (
        .clk        (ecc_clk),
        .rst        (rst),
        .log_clear  (ue_clear),
        .log_event  (ecc_ev_uerr),
        .ev_row     (ecc_ev_row),
        .ev_col     (ecc_ev_col),
        .ev_bank    (ecc_ev_bank),
        .ev_syndrome(ecc_ev_syndrome),
        .log_valid  (ue_valid),
        .row_word   (ue_row_word),
        .loc_word   (ue_loc_word),
        .synd_word  (ue_synd_word)
    );

    /* verilator lint_off UNUSEDSIGNAL */
    // The corrected log's valid flag is read in its syndrome word; ECC_ADDR picks by UE valid.
    wire ce_valid;
    /* verilator lint_on UNUSEDSIGNAL */
    fl_regs_ecc_log #(
        .ROW_W      (ROW_W),
        .COL_W      (COL_W),
        .BANK_W     (BANK_W),
        .KEEP_FIRST (0)
    ) u_ce_log (
        .clk        (ecc_clk),
        .rst        (rst),
        .log_clear  (ce_clear),
        .log_event  (ecc_ev_cerr && !ecc_ev_uerr),
        .ev_row     (ecc_ev_row),
        .ev_col     (ecc_ev_col),
        .ev_bank    (ecc_ev_bank),
        .ev_syndrome(ecc_ev_syndrome),
        .log_valid  (ce_valid),
        .row_word   (ce_row_word),
        .loc_word   (ce_loc_word),
        .synd_word  (ce_synd_word)
    );

    wire [32*6-1:0] ecc_log = {
        ce_synd_word, ce_loc_word, ce_row_word, ue_synd_word, ue_loc_word, ue_row_word
    };

    // ECC_ADDR: {row[15:0], column[9:0], bank[5:0]} of the shown log (rows above 16 bits only
    // in ECC_*_ROW); ECC_SYND: {it is the uncorrectable log, syndrome}.
    /* verilator lint_off UNUSEDSIGNAL */
    // ECC_ADDR has room for 16 row bits, 10 column bits and 6 bank bits of the log words.
    wire [31:0] shown_row = ue_valid ? ue_row_word : ce_row_word;
    wire [31:0] shown_loc = ue_valid ? ue_loc_word : ce_loc_word;
    wire [31:0] shown_synd = ue_valid ? ue_synd_word : ce_synd_word;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [31:0] ecc_addr_word = {
        shown_row[15:0], shown_loc[LOG_COL_W-1:0], shown_loc[16+:LOG_BANK_W]
    };
    wire [8:0]  ecc_synd_word = {ue_valid, shown_synd[7:0]};

    // ------------------------------------------------------------------ read data
    always @* begin
        case (reg_addr)
            A_ECC_CE:    rdata = ecc_ce_cnt_reg;
            A_ECC_UE:    rdata = ecc_ue_cnt_reg;
            A_ECC_ADDR:  rdata = ecc_addr_word;
            A_ECC_SYND:  rdata = {23'd0, ecc_synd_word};
            A_POISON:    rdata = poison_cnt_reg;
            A_PERF_CTRL: rdata = 32'd0;
            default: begin
                if (in_perf) begin
                    rdata = perf_snap[{win_idx, 5'd0}+:32];
                end else if (in_ecc_log) begin
                    rdata = ecc_log[{win_idx, 5'd0}+:32];
                end else begin
                    rdata = 32'd0;
                end
            end
        endcase
    end

endmodule
