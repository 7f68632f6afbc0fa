// fl_dfi_rd: read-data path of the DFI datapath. Asserts dfi_rddata_en for every RD, keeps the
// reads in flight in command order (read tag FIFO), gathers dfi_rddata by dfi_rddata_valid into
// lines, decodes SECDED per word and sends each line to the ROB or, for a fill read, to the
// write data buffer; logs corrected and uncorrectable words.
// Latency: RD at DRAM clock T (command bus cycle c, T = 4(c+1)+p): dfi_rddata_en on clocks
// T+trddata_en .. +3 (trddata_en limited to 0..TRDEN_MAX). The cycle that carries the last
// valid phase of a line is X: line captured in X+1, decoded and registered in X+2 (rd_valid or
// fill_valid with the ECC event). Handshakes: none; the PHY returns lines in command order, each
// on four valid phases that may start at any phase and span two cycles.
// Word w of a line is beat w: data = rddata beat[DQ_W-1:0], check = beat[DQ_W +: ECC_W]; beats
// 2k and 2k+1 form one phase (low half first).
`include "fl_defs.vh"

module fl_dfi_rd #(
    parameter integer DQ_W      = 64,
    parameter integer ECC_W     = 8,
    parameter integer BANK_W    = 5,
    parameter integer ROW_W     = 16,
    parameter integer COL_W     = 10,
    parameter integer ROB_W     = 6,
    parameter integer WB_W      = 5,
    parameter integer TAG_W     = 7,
    parameter integer ROB_DEPTH = 64
) (
    input  wire                               clk,
    input  wire                               rst,
    // Configuration
    input  wire [                       15:0] cfg_rddata_en,      // trddata_en, nCK
    input  wire                               cfg_ecc_en,
    // Command bus
    input  wire                               cmd_col_valid,
    input  wire                               cmd_col_write,
    input  wire [                 BANK_W-1:0] cmd_col_bank,
    input  wire [                  COL_W-4:0] cmd_col_burst,      // column bits COL_W-1:3
    input  wire [            `FL_PHASE_W-1:0] cmd_col_phase,
    input  wire [                  TAG_W-1:0] cmd_col_tag,
    input  wire                               cmd_row_valid,
    input  wire [         `FL_ROW_TYPE_W-1:0] cmd_row_type,
    input  wire [                 BANK_W-1:0] cmd_row_bank,
    input  wire [                  ROW_W-1:0] cmd_row_row,        // row of an ACT
    // DFI read data group, phase k at [k*W +: W]
    output wire [             `FL_PHASES-1:0] dfi_rddata_en,
    input  wire [`FL_PHASES*2*(DQ_W+8)-1:0]   dfi_rddata,
    input  wire [             `FL_PHASES-1:0] dfi_rddata_valid,
    // To the ROB
    output wire                               rd_valid,
    output wire [                  ROB_W-1:0] rd_rob_idx,
    output wire [                 8*DQ_W-1:0] rd_data,
    output wire [                 `FL_BL-1:0] rd_uerr,
    output wire                               rd_cerr,
    // To the write data buffer (fill reads)
    output wire                               fill_valid,
    output wire [                   WB_W-1:0] fill_line,
    output wire [                 8*DQ_W-1:0] fill_data,
    output wire [                 `FL_BL-1:0] fill_uerr,
    // ECC log
    output wire                               ecc_ev_cerr,
    output wire                               ecc_ev_uerr,
    output wire [                 BANK_W-1:0] ecc_ev_bank,
    output wire [                  ROW_W-1:0] ecc_ev_row,
    output wire [                  COL_W-1:0] ecc_ev_col,
    output wire [                        7:0] ecc_ev_syndrome,
    // Events and status
    output wire                               ev_rd_data,         // one line on the DFI
    output wire                               rd_idle
);

    localparam integer NPH = `FL_PHASES;
    localparam integer WORDS = `FL_BL;
    localparam integer LANE_W = DQ_W + 8;
    localparam integer PH_W = 2 * LANE_W;
    localparam integer CW_W = DQ_W + ECC_W;  // one received code word
    localparam integer NBANK = 1 << BANK_W;
    localparam integer TRDEN_MAX = `FL_RDDATA_EN_MAX;
    // Schedule bits: latest enable is phase 3 + TRDEN_MAX + 3, rounded up to whole cycles.
    localparam integer RDEN_SPAN = ((3 + TRDEN_MAX + NPH + NPH - 1) / NPH) * NPH;
    localparam integer SW = 7;  // width of a DRAM-clock offset
    // Reads in flight: at most one per ROB entry and one per fill line, and at most one RD
    // per cycle over the read latency L = trddata_en + tphy_rdlat: a RD at phase p pops
    // 1 + floor((p + L + 3) / 4) cycles after its push (the push of a full FIFO is taken
    // with the pop), so LAT_DEPTH entries cover L up to FL_RD_LAT_MAX at p = 3.
    localparam integer RD_BOUND = ROB_DEPTH + (1 << WB_W);
    localparam integer LAT_DEPTH = 1 + (3 + `FL_RD_LAT_MAX + 3) / NPH;
    localparam integer TAGQ_DEPTH = (RD_BOUND < LAT_DEPTH) ? RD_BOUND : LAT_DEPTH;
    localparam integer CB_W = COL_W - 3;  // column of the burst (bits 2:0 = 0)
    localparam integer IDX_W = TAG_W - 1;  // ROB entry or fill line
    localparam integer TAGQ_W = TAG_W + BANK_W + ROW_W + CB_W;
    localparam [15:0] TRDEN_MAX_V = TRDEN_MAX[15:0];

    initial begin
        if (DQ_W != 64 && DQ_W != 32) begin
            $error("fl_dfi_rd: DQ_W must be 64 or 32 (%m)");
            $finish;
        end
        if (ECC_W != ((DQ_W == 64) ? 8 : 7)) begin
            $error("fl_dfi_rd: ECC_W must be 8 for DQ_W 64 and 7 for DQ_W 32 (%m)");
            $finish;
        end
        if (TAG_W != 1 + ((ROB_W > WB_W) ? ROB_W : WB_W)) begin
            $error("fl_dfi_rd: TAG_W must be 1 + max(ROB_W, WB_W) (%m)");
            $finish;
        end
        if ((1 << ROB_W) != ROB_DEPTH) begin
            $error("fl_dfi_rd: ROB_DEPTH must be 2^ROB_W (%m)");
            $finish;
        end
        if (COL_W < 3) begin
            $error("fl_dfi_rd: COL_W must be at least 3 (%m)");
            $finish;
        end
        if (RDEN_SPAN >= (1 << SW)) begin
            $error("fl_dfi_rd: read-enable schedule offset does not fit (%m)");
            $finish;
        end
    end

    // ---------------------------------------------------------------- open row per bank
    // Kept from ACT commands; read at RD issue to log the row of an ECC event.
    reg  [NBANK*ROW_W-1:0] row_tbl_reg;
    wire                   act_valid;
    reg  [      ROW_W-1:0] rd_row;

    assign act_valid = cmd_row_valid && (cmd_row_type == `FL_ROW_ACT);

    always @* begin : p_rd_row
        integer b;
        rd_row = {ROW_W{1'b0}};
        for (b = 0; b < NBANK; b = b + 1) begin
            if (cmd_col_bank == b[BANK_W-1:0]) begin
                rd_row = row_tbl_reg[b*ROW_W+:ROW_W];
            end
        end
    end

    always @(posedge clk) begin : p_row_tbl
        integer b;
        for (b = 0; b < NBANK; b = b + 1) begin
            if (act_valid && (cmd_row_bank == b[BANK_W-1:0])) begin
                row_tbl_reg[b*ROW_W+:ROW_W] <= cmd_row_row;
            end
        end
    end

    // ---------------------------------------------------------------- read tag FIFO
    // One entry per RD in command order: {tag, bank, row, col[COL_W-1:3]}. A RD that finds the
    // FIFO full (beyond the supported latencies) gets no dfi_rddata_en, so later reads stay
    // aligned.
    wire                          rd_issue;
    wire                          tagq_ready;
    wire                          rd_accept;
    wire                          tagq_valid;
    wire                          tagq_pop;
    wire [            TAGQ_W-1:0] tagq_head;
    wire [$clog2(TAGQ_DEPTH+1)-1:0] tagq_level;


    assign rd_issue  = cmd_col_valid && !cmd_col_write;
    assign rd_accept = rd_issue && tagq_ready;

    fl_fifo_sync #(
        .WIDTH(TAGQ_W),
        .DEPTH(TAGQ_DEPTH)
    ) u_tagq (
        .clk    (clk),
        .rst    (rst),
        .s_valid(rd_issue),
        .s_ready(tagq_ready),
        .s_data ({cmd_col_tag, cmd_col_bank, rd_row, cmd_col_burst}),
        .m_valid(tagq_valid),
        .m_ready(tagq_pop),
        .m_data (tagq_head),
        .level  (tagq_level)
    );

    // ---------------------------------------------------------------- rddata_en schedule
    // Enable on DRAM clocks T + trddata_en .. + 3 (fl_dfi_window).
    reg  [       SW-1:0] trden_lim;
    wire [       SW-1:0] rden_start;

    always @* begin
        trden_lim = cfg_rddata_en[SW-1:0];
        if (cfg_rddata_en > TRDEN_MAX_V) begin
            trden_lim = TRDEN_MAX_V[SW-1:0];
        end
    end

    assign rden_start = {{(SW - `FL_PHASE_W) {1'b0}}, cmd_col_phase} + trden_lim;

    wire rden_pending;

    fl_dfi_window #(
        .SPAN(RDEN_SPAN),
        .OW  (SW),
        .LEN (NPH)
    ) u_rden (
        .clk      (clk),
        .rst      (rst),
        .ev_valid (rd_accept),
        .ev_offset(rden_start),
        .out      (dfi_rddata_en),
        .pending  (rden_pending)
    );


    // ---------------------------------------------------------------- gather
    // cnt_reg: slots (phase pairs of beats) of the current line already held. Valid phase k
    // goes to slot pre[k] = cnt + (valid phases before k): slots 0..3 of the current line, 4..7
    // the first slots of the next one. A line completes on the phase that fills slot 3; at most
    // one line completes per cycle.
    reg  [         1:0] cnt_reg;
    reg  [         2:0] pre;
    reg  [     NPH-1:0] any_sel;
    reg                 line_done;
    reg  [         1:0] cnt_next;
    reg  [NPH*PH_W-1:0] asm_reg;
    reg  [NPH*PH_W-1:0] line_slots;
    reg  [NPH*PH_W-1:0] asm_next;

    // Both loop variables are assigned on every path (s is only stepped for valid phases).
    always @* begin : p_gather
        integer k;
        integer s;
        s          = 0;
        pre        = {1'b0, cnt_reg};
        line_done  = 1'b0;
        any_sel    = {NPH{1'b0}};
        line_slots = asm_reg;
        asm_next   = asm_reg;
        for (k = 0; k < NPH; k = k + 1) begin
            if (dfi_rddata_valid[k]) begin
                for (s = 0; s < NPH; s = s + 1) begin
                    if (pre[1:0] == s[1:0]) begin
                        any_sel[s]             = 1'b1;
                        asm_next[s*PH_W+:PH_W] = dfi_rddata[k*PH_W+:PH_W];
                        if (!pre[2]) begin
                            line_slots[s*PH_W+:PH_W] = dfi_rddata[k*PH_W+:PH_W];
                        end
                    end
                end
                if (pre == 3'd3) begin
                    line_done = 1'b1;
                end
                pre = pre + 3'd1;
            end
        end
        cnt_next = pre[1:0];
    end

    assign tagq_pop = line_done && tagq_valid;

    // ---------------------------------------------------------------- capture stage
    reg                  cap_valid_reg;
    reg                  ev_rd_reg;
    reg [WORDS*CW_W-1:0] cap_word_reg;
    reg [    TAGQ_W-1:0] cap_info_reg;
    reg [WORDS*CW_W-1:0] line_words;

    // Received code words: beat w = slot w/2, half w%2.
    always @* begin : p_words
        integer w;
        for (w = 0; w < WORDS; w = w + 1) begin
            line_words[w*CW_W+:CW_W] = line_slots[w*LANE_W+:CW_W];
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            cnt_reg       <= 2'd0;
            cap_valid_reg <= 1'b0;
            ev_rd_reg     <= 1'b0;
        end else begin
            cnt_reg       <= cnt_next;
            cap_valid_reg <= tagq_pop;
            ev_rd_reg     <= line_done;
        end
    end

    always @(posedge clk) begin : p_capture
        integer s;
        for (s = 0; s < NPH; s = s + 1) begin
            if (any_sel[s]) begin
                asm_reg[s*PH_W+:PH_W] <= asm_next[s*PH_W+:PH_W];
            end
        end
        if (tagq_pop) begin
            cap_word_reg <= line_words;
            cap_info_reg <= tagq_head;
        end
    end

    // ---------------------------------------------------------------- decode stage
    wire [WORDS*DQ_W-1:0]  dec_data;
    wire [     WORDS-1:0]  dec_cerr;
    wire [     WORDS-1:0]  dec_uerr;
    wire [WORDS*ECC_W-1:0] dec_syn;

    genvar gw;
    generate
        for (gw = 0; gw < WORDS; gw = gw + 1) begin : g_word
            wire [ DQ_W-1:0] word_data;
            wire [ECC_W-1:0] word_check;
            wire [ DQ_W-1:0] corr_data;
            wire             corr_cerr;
            wire             corr_uerr;

            assign word_data  = cap_word_reg[gw*CW_W+:DQ_W];
            assign word_check = cap_word_reg[gw*CW_W+DQ_W+:ECC_W];

            fl_ecc_dec #(
                .DATA_W(DQ_W),
                .ECC_W (ECC_W)
            ) u_dec (
                .data    (word_data),
                .check   (word_check),
                .data_out(corr_data),
                .cerr    (corr_cerr),
                .uerr    (corr_uerr),
                .syndrome(dec_syn[gw*ECC_W+:ECC_W])
            );

            // With ECC off the data passes unchanged and no error is reported.
            assign dec_data[gw*DQ_W+:DQ_W] = cfg_ecc_en ? corr_data : word_data;
            assign dec_cerr[gw]            = cfg_ecc_en && corr_cerr;
            assign dec_uerr[gw]            = cfg_ecc_en && corr_uerr;
        end
    endgenerate

    // First word with an uncorrectable error, else the first corrected word.
    reg [ ECC_W-1:0] ev_syn;
    reg [       2:0] ev_word;
    integer          e;

    always @* begin
        ev_syn   = {ECC_W{1'b0}};
        ev_word  = 3'd0;
        for (e = WORDS - 1; e >= 0; e = e - 1) begin
            if (dec_cerr[e]) begin
                ev_syn  = dec_syn[e*ECC_W+:ECC_W];
                ev_word = e[2:0];
            end
        end
        for (e = WORDS - 1; e >= 0; e = e - 1) begin
            if (dec_uerr[e]) begin
                ev_syn   = dec_syn[e*ECC_W+:ECC_W];
                ev_word  = e[2:0];
            end
        end
    end

    // Fields of the captured tag entry.
    wire [TAG_W-1:0]  cap_tag;
    wire [BANK_W-1:0] cap_bank;
    wire [ROW_W-1:0]  cap_row;
    wire [CB_W-1:0]   cap_col;
    wire              cap_fill;

    assign cap_tag  = cap_info_reg[TAGQ_W-1-:TAG_W];
    assign cap_bank = cap_info_reg[ROW_W+CB_W+:BANK_W];
    assign cap_row  = cap_info_reg[CB_W+:ROW_W];
    assign cap_col  = cap_info_reg[0+:CB_W];
    assign cap_fill = cap_tag[TAG_W-1];

    reg                  rd_valid_reg;
    reg                  fill_valid_reg;
    reg                  ev_cerr_reg;
    reg                  ev_uerr_reg;
    reg [     IDX_W-1:0] out_idx_reg;
    reg [WORDS*DQ_W-1:0] out_data_reg;
    reg [     WORDS-1:0] out_uerr_reg;
    reg                  out_cerr_reg;
    reg [    BANK_W-1:0] ev_bank_reg;
    reg [     ROW_W-1:0] ev_row_reg;
    reg [     COL_W-1:0] ev_col_reg;
    reg [     ECC_W-1:0] ev_syn_reg;
    wire                 any_cerr;
    wire                 any_uerr;

    assign any_cerr = dec_cerr != {WORDS{1'b0}};
    assign any_uerr = dec_uerr != {WORDS{1'b0}};

    // The line index is decoded into one-hot controls by the ROB and the write buffer: reset,
    // so that it is never an unwritten value, even while rd_valid and fill_valid are low.
    always @(posedge clk) begin
        if (rst) begin
            rd_valid_reg   <= 1'b0;
            fill_valid_reg <= 1'b0;
            ev_cerr_reg    <= 1'b0;
            ev_uerr_reg    <= 1'b0;
            out_idx_reg    <= {IDX_W{1'b0}};
        end else begin
            rd_valid_reg   <= cap_valid_reg && !cap_fill;
            fill_valid_reg <= cap_valid_reg && cap_fill;
            ev_cerr_reg    <= cap_valid_reg && any_cerr;
            ev_uerr_reg    <= cap_valid_reg && any_uerr;
            if (cap_valid_reg) begin
                out_idx_reg <= cap_tag[IDX_W-1:0];
            end
        end
    end

    always @(posedge clk) begin
        if (cap_valid_reg) begin
            out_data_reg <= dec_data;
            out_uerr_reg <= dec_uerr;
            out_cerr_reg <= any_cerr;
        end
        if (cap_valid_reg && (any_cerr || any_uerr)) begin
            ev_bank_reg <= cap_bank;
            ev_row_reg  <= cap_row;
            // Column of the logged word: the burst's column with the beat in bits 2:0.
            ev_col_reg  <= {cap_col, ev_word};
            ev_syn_reg  <= ev_syn;
        end
    end

    assign rd_valid        = rd_valid_reg;
    assign rd_rob_idx      = out_idx_reg[ROB_W-1:0];
    assign rd_data         = out_data_reg;
    assign rd_uerr         = out_uerr_reg;
    assign rd_cerr         = out_cerr_reg;
    assign fill_valid      = fill_valid_reg;
    assign fill_line       = out_idx_reg[WB_W-1:0];
    assign fill_data       = out_data_reg;
    assign fill_uerr       = out_uerr_reg;
    assign ecc_ev_cerr     = ev_cerr_reg;
    assign ecc_ev_uerr     = ev_uerr_reg;
    assign ecc_ev_bank     = ev_bank_reg;
    assign ecc_ev_row      = ev_row_reg;
    assign ecc_ev_col      = ev_col_reg;
    assign ecc_ev_syndrome = {{(8 - ECC_W) {1'b0}}, ev_syn_reg};
    assign ev_rd_data      = ev_rd_reg;
    assign rd_idle         = (tagq_level == 0) && (cnt_reg == 2'd0) && !cap_valid_reg &&
        !rd_valid_reg && !fill_valid_reg && !rden_pending;

endmodule
