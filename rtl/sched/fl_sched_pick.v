`include "fl_defs.vh"

// fl_sched_pick: second stage of the command scheduler and its command bus. In cycle t + 1 it
// picks, from the candidates that fl_sched_cand registered in t, one column command
// (fl_sched_colpick, with the history and table switch of fl_sched_hist and the back-to-back
// codes of fl_sched_b2b) and one row-slot command (fl_sched_rowpick), checked against the
// fl_bank flags registered at the end of t and the bus of t + 1, and registers them as the
// command bus of t + 2. The column pick avoids the bank of every registered queue PRE candidate
// and the rank of a registered PREA candidate, so that the row pick does not depend on it; the
// row pick moves a row command off the column command's phase.
// Latency: candidates of t, picks in t + 1, command on the bus (registered outputs) in t + 2.
// Handshakes: bus_init_ack and bus_pwr_ack are the ready of init_cmd and pwr_req, high in the
// cycle their command is on the bus (or the request is dropped); other signals are levels.
module fl_sched_pick #(
    parameter integer RDQ_DEPTH = 32,
    parameter integer WRQ_DEPTH = 32,
    parameter integer BANK_W    = 5,
    parameter integer NBANK     = 32,
    parameter integer BG_W      = 2,
    parameter integer BA_W      = 2,
    parameter integer ROW_W     = 16,
    parameter integer COL_W     = 10,
    parameter integer ROB_W     = 6,
    parameter integer TAG_W     = 7,
    parameter integer NUM_RANKS = 2
) (
    input  wire                                  clk,
    input  wire                                  rst,
    // ---------------------------------------------------------------- configuration, control
    input  wire                                  mode_inorder,
    input  wire                                  mode_adaptive,
    input  wire                                  cfg_ap_en,
    input  wire [                          15:0] cfg_hist_period,
    input  wire [                           7:0] cfg_hist_hi_ratio,
    input  wire [                           7:0] cfg_hist_lo_ratio,
    input  wire [                  `FL_TM_W-1:0] cfg_timing,
    input  wire                                  go,            // init done, no PHY update
    input  wire                                  side_wr,       // writes preferred
    input  wire [                           1:0] rank_block2,   // per rank; absent rank: 1
    // ---------------------------------------------------------------- read queue candidates
    input  wire [      (1 << (2 + BG_W))-1:0]    rg_valid,
    input  wire [(1 << (2 + BG_W))*$clog2(RDQ_DEPTH)-1:0] rg_idx,
    input  wire [ (1 << (2 + BG_W))*BA_W-1:0]    rg_ba,
    input  wire [      (1 << (2 + BG_W))-1:0]    rg_aged,
    input  wire [      (1 << (2 + BG_W))-1:0]    rg_hiqos,
    input  wire [      (1 << (2 + BG_W))-1:0]    rg_miss,
    input  wire [(1 << (2 + BG_W))*$clog2(RDQ_DEPTH)-1:0] rg_age,
    input  wire [                           1:0] rio_valid,
    input  wire [       2*$clog2(RDQ_DEPTH)-1:0] rio_idx,
    input  wire [                  2*BANK_W-1:0] rio_bank,
    input  wire [                           1:0] rio_ap,
    input  wire [                           1:0] rio_miss,
    input  wire [                 NUM_RANKS-1:0] rw_valid,
    input  wire [               NUM_RANKS*3-1:0] rw_key,
    input  wire [          NUM_RANKS*BANK_W-1:0] rw_bank,
    input  wire [NUM_RANKS*$clog2(RDQ_DEPTH)-1:0] rw_idx,
    input  wire [                 NUM_RANKS-1:0] rw_hiqos,
    // ---------------------------------------------------------------- write queue candidates
    input  wire [      (1 << (2 + BG_W))-1:0]    wg_valid,
    input  wire [(1 << (2 + BG_W))*$clog2(WRQ_DEPTH)-1:0] wg_idx,
    input  wire [ (1 << (2 + BG_W))*BA_W-1:0]    wg_ba,
    input  wire [      (1 << (2 + BG_W))-1:0]    wg_aged,
    input  wire [      (1 << (2 + BG_W))-1:0]    wg_hiqos,
    input  wire [      (1 << (2 + BG_W))-1:0]    wg_miss,
    input  wire [(1 << (2 + BG_W))*$clog2(WRQ_DEPTH)-1:0] wg_age,
    input  wire [                           1:0] wio_valid,
    input  wire [       2*$clog2(WRQ_DEPTH)-1:0] wio_idx,
    input  wire [                  2*BANK_W-1:0] wio_bank,
    input  wire [                           1:0] wio_rd,
    input  wire [                           1:0] wio_ap,
    input  wire [                           1:0] wio_miss,
    input  wire [                 NUM_RANKS-1:0] ww_valid,
    input  wire [               NUM_RANKS*3-1:0] ww_key,
    input  wire [          NUM_RANKS*BANK_W-1:0] ww_bank,
    input  wire [NUM_RANKS*$clog2(WRQ_DEPTH)-1:0] ww_idx,
    input  wire [                 NUM_RANKS-1:0] ww_rdcls,
    input  wire [                 NUM_RANKS-1:0] ww_hiqos,
    input  wire [                 WRQ_DEPTH-1:0] wq_rdcls,      // fill RD that a read waits on
    // ---------------------------------------------------------------- summaries, maintenance
    input  wire [                   NBANK*2-1:0] bs_hit_cnt,
    input  wire [                     NBANK-1:0] bs_conflict,
    input  wire [                 NUM_RANKS-1:0] m_valid,
    input  wire [  NUM_RANKS*`FL_ROW_TYPE_W-1:0] m_type,
    input  wire [                 NUM_RANKS-1:0] m_pwr,
    input  wire                                  i_valid,
    // ---------------------------------------------------------------- queue entry fields
    input  wire [           RDQ_DEPTH*COL_W-1:0] rq_col,
    input  wire [           RDQ_DEPTH*ROB_W-1:0] rq_tag,
    input  wire [           RDQ_DEPTH*ROW_W-1:0] rq_row,
    input  wire [                 WRQ_DEPTH-1:0] wq_fill,
    input  wire [           WRQ_DEPTH*COL_W-1:0] wq_col,
    input  wire [           WRQ_DEPTH*ROW_W-1:0] wq_row,
    // ---------------------------------------------------------------- arbiter grants
    input  wire                                  a_rd_valid,
    input  wire                                  a_wr_valid,
    // ---------------------------------------------------------------- fl_bank flags
    input  wire [                     NBANK-1:0] bank_open,
    input  wire [                     NBANK-1:0] bank_rd_ok,
    input  wire [                     NBANK-1:0] bank_wr_ok,
    input  wire [                     NBANK-1:0] bank_act_ok,
    input  wire [                     NBANK-1:0] bank_pre_ok,
    input  wire [                     NBANK-1:0] bank_rda_ok,
    input  wire                                  wra_ok,
    input  wire [                   NBANK*2-1:0] bank_rd_ph,
    input  wire [                   NBANK*2-1:0] bank_wr_ph,
    input  wire [                   NBANK*2-1:0] bank_act_ph,
    input  wire [                   NBANK*2-1:0] bank_pre_ph,
    input  wire [                 NUM_RANKS-1:0] rank_ref_ok,
    input  wire [                 NUM_RANKS-1:0] rank_mrs_ok,
    input  wire [                 NUM_RANKS-1:0] rank_zq_ok,
    input  wire [                 NUM_RANKS-1:0] rank_sr_ok,
    input  wire [                 NUM_RANKS-1:0] rank_pd_ok,
    // ---------------------------------------------------------------- power manager, init
    input  wire                                  pwr_req_valid,
    input  wire [            `FL_ROW_TYPE_W-1:0] pwr_req_type,
    input  wire                                  pwr_req_rank,
    input  wire [            `FL_ROW_TYPE_W-1:0] init_cmd_type,
    input  wire [                    BANK_W-1:0] init_cmd_bank,
    input  wire [            `FL_DFI_ADDR_W-1:0] init_cmd_addr,
    input  wire                                  init_done,
    input  wire                                  upd_block,
    // ---------------------------------------------------------------- command bus
    output wire                                  bus_col_valid,
    output wire                                  bus_col_write,
    output wire                                  bus_col_ap,
    output wire                                  bus_col_fill,  // fill RD of a write entry
    output wire [                    BANK_W-1:0] bus_col_bank,
    output wire [                     COL_W-1:0] bus_col_col,
    output wire [               `FL_PHASE_W-1:0] bus_col_phase,
    output wire [                     TAG_W-1:0] bus_col_tag,
    output wire                                  bus_rd_issue,  // RD of a read-queue entry
    output wire [         $clog2(RDQ_DEPTH)-1:0] bus_rd_idx,
    output wire                                  bus_wr_issue,  // WR or fill RD of a write
    output wire [         $clog2(WRQ_DEPTH)-1:0] bus_wr_idx,
    output wire                                  bus_row_valid,
    output wire                                  bus_row_rank_cmd,
    output wire [            `FL_ROW_TYPE_W-1:0] bus_row_type,
    output wire [                    BANK_W-1:0] bus_row_bank,
    output wire [            `FL_DFI_ADDR_W-1:0] bus_row_addr,
    output wire [               `FL_PHASE_W-1:0] bus_row_phase,
    output wire                                  bus_init_ack,  // init_cmd_ready
    output wire                                  bus_pwr_ack,   // pwr_req_ready
    output wire                                  bus_ev_hit,
    output wire                                  bus_ev_miss,
    // Column after column two cycles apart (fl_sched_b2b), for the first stage
    output wire [                           2:0] tb_ok,
    output wire [               `FL_TABLE_W-1:0] sched_table
);

    localparam integer RIW = $clog2(RDQ_DEPTH);
    localparam integer WIW = $clog2(WRQ_DEPTH);
    localparam integer PH_W = `FL_PHASE_W;
    localparam integer TYPE_W = `FL_ROW_TYPE_W;
    localparam integer ADDR_W = `FL_DFI_ADDR_W;

    initial begin
        if ((TAG_W != 1 + ((ROB_W > WIW) ? ROB_W : WIW)) || (ROB_W < 1) ||
            (NBANK != (1 << BANK_W)) || (NUM_RANKS < 1) || (NUM_RANKS > 2)) begin
            $error("fl_sched_pick: TAG_W, NBANK or NUM_RANKS inconsistent (%m)");
            $finish;
        end
    end

    // ------------------------------------------------------------------ command bus registers
    reg                 col_valid_reg;
    reg                 col_write_reg;
    reg                 col_ap_reg;
    reg                 col_fill_reg;
    reg  [BANK_W-1:0]   col_bank_reg;
    reg  [COL_W-1:0]    col_col_reg;
    reg  [PH_W-1:0]     col_phase_reg;
    reg  [TAG_W-1:0]    col_tag_reg;
    reg                 rd_issue_reg;
    reg  [RIW-1:0]      rd_idx_reg;
    reg                 wr_issue_reg;
    reg  [WIW-1:0]      wr_idx_reg;
    reg                 row_valid_reg;
    reg                 row_rank_cmd_reg;
    reg  [TYPE_W-1:0]   row_type_reg;
    reg  [BANK_W-1:0]   row_bank_reg;
    reg  [ADDR_W-1:0]   row_addr_reg;
    reg  [PH_W-1:0]     row_phase_reg;
    reg                 init_ack_reg;
    reg                 pwr_ack_reg;
    reg                 last_row_rank_reg;
    reg                 ev_hit_reg;
    reg                 ev_miss_reg;

    // ------------------------------------------------------------------ back-to-back codes
    wire [1:0] ob_ok;
    wire [2*PH_W-1:0] ob_ph;

    fl_sched_b2b u_b2b (
        .clk          (clk),
        .cfg_timing   (cfg_timing),
        .bus_col_phase(col_phase_reg),
        .tb_ok        (tb_ok),
        .ob_ok        (ob_ok),
        .ob_ph        (ob_ph)
    );

    // ------------------------------------------------------------------ history
    wire last_rank;
    wire [BG_W-1:0] last_bg;
    wire [63:0] better;

    // ------------------------------------------------------------------ stage 2: column pick
    wire cp_valid;
    wire cp_wq;
    wire [RIW-1:0] cp_rq_idx;
    wire [WIW-1:0] cp_wq_idx;
    wire cp_write;
    wire cp_fill;
    wire [BANK_W-1:0] cp_bank;
    wire [COL_W-1:0] cp_col;
    wire [TAG_W-1:0] cp_tag;
    wire [PH_W-1:0] cp_phase;
    wire cp_ap;
    wire cp_miss;

    // Row commands that the row pick may choose in the same cycle and that a column command
    // to the same bank (queue PRE) or rank (PREA) would conflict with; the column pick avoids
    // them, so that the row pick does not depend on the column pick. ACT, REF, ZQ, MRS, SRE,
    // PDE, SRX and PDX cannot meet a column command of the same cycle on their bank or rank:
    // the flags of one cycle never allow both (bank closed or open, rank in or out of
    // power-down).
    wire [2*NUM_RANKS-1:0] pre_cand_valid;
    wire [2*NUM_RANKS*BANK_W-1:0] pre_cand_bank = {ww_bank, rw_bank};
    wire [1:0] prea_cand;
    genvar gr;
    generate
        for (gr = 0; gr < NUM_RANKS; gr = gr + 1) begin : g_pre_cand
            assign pre_cand_valid[gr] = rw_valid[gr] && !rw_key[gr*3];
            assign pre_cand_valid[NUM_RANKS+gr] = ww_valid[gr] && !ww_key[gr*3];
            assign prea_cand[gr] = m_valid[gr] && (m_type[gr*TYPE_W+:TYPE_W] == `FL_ROW_PREA);
        end
        if (NUM_RANKS < 2) begin : g_prea_one_rank
            assign prea_cand[1] = 1'b0;
        end
    endgenerate

    fl_sched_colpick #(
        .RQ       (RDQ_DEPTH),
        .WQ       (WRQ_DEPTH),
        .BANK_W   (BANK_W),
        .NBANK    (NBANK),
        .BG_W     (BG_W),
        .BA_W     (BA_W),
        .COL_W    (COL_W),
        .ROB_W    (ROB_W),
        .TAG_W    (TAG_W),
        .NUM_RANKS(NUM_RANKS)
    ) u_colpick (
        .rg_valid        (rg_valid),
        .rg_idx          (rg_idx),
        .rg_ba           (rg_ba),
        .rg_aged         (rg_aged),
        .rg_hiqos        (rg_hiqos),
        .rg_miss         (rg_miss),
        .rg_age          (rg_age),
        .rio_valid       (rio_valid),
        .rio_idx         (rio_idx),
        .rio_bank        (rio_bank),
        .rio_ap          (rio_ap),
        .rio_miss        (rio_miss),
        .rq_col          (rq_col),
        .rq_tag          (rq_tag),
        .wg_valid        (wg_valid),
        .wg_idx          (wg_idx),
        .wg_ba           (wg_ba),
        .wg_aged         (wg_aged),
        .wg_hiqos        (wg_hiqos),
        .wg_miss         (wg_miss),
        .wg_age          (wg_age),
        .wio_valid       (wio_valid),
        .wio_idx         (wio_idx),
        .wio_bank        (wio_bank),
        .wio_rd          (wio_rd),
        .wio_ap          (wio_ap),
        .wio_miss        (wio_miss),
        .wq_fill         (wq_fill),
        .wq_fill_rd      (wq_rdcls),
        .wq_col          (wq_col),
        .bs_hit_cnt      (bs_hit_cnt),
        .bs_conflict     (bs_conflict),
        .bank_rda_ok     (bank_rda_ok),
        .wra_ok          (wra_ok),
        .bank_rd_ok      (bank_rd_ok),
        .bank_wr_ok      (bank_wr_ok),
        .bank_rd_ph      (bank_rd_ph),
        .bank_wr_ph      (bank_wr_ph),
        .bus_col_valid   (col_valid_reg),
        .bus_col_write   (col_write_reg),
        .bus_col_fill    (col_fill_reg),
        .bus_col_bank    (col_bank_reg),
        .bus_col_rq      (rd_issue_reg),
        .bus_col_rq_idx  (rd_idx_reg),
        .bus_col_wq      (wr_issue_reg),
        .bus_col_wq_idx  (wr_idx_reg),
        .bus_row_valid   (row_valid_reg),
        .bus_row_rank_cmd(row_rank_cmd_reg),
        .bus_row_bank    (row_bank_reg),
        .ob_ok           (ob_ok),
        .ob_ph           (ob_ph),
        .pre_cand_valid  (pre_cand_valid),
        .pre_cand_bank   (pre_cand_bank),
        .prea_cand       (prea_cand),
        .last_rank       (last_rank),
        .last_bg         (last_bg),
        .better          (better),
        .mode_adaptive   (mode_adaptive),
        .mode_inorder    (mode_inorder),
        .side_wr         (side_wr),
        .rank_block      (rank_block2),
        .go              (go),
        .p_valid         (cp_valid),
        .p_wq            (cp_wq),
        .p_rq_idx        (cp_rq_idx),
        .p_wq_idx        (cp_wq_idx),
        .p_write         (cp_write),
        .p_fill          (cp_fill),
        .p_bank          (cp_bank),
        .p_col           (cp_col),
        .p_tag           (cp_tag),
        .p_phase         (cp_phase),
        .p_ap            (cp_ap),
        .p_miss          (cp_miss)
    );

    fl_sched_hist #(
        .BG_W(BG_W)
    ) u_hist (
        .clk              (clk),
        .rst              (rst),
        .cfg_hist_period  (cfg_hist_period),
        .cfg_hist_hi_ratio(cfg_hist_hi_ratio),
        .cfg_hist_lo_ratio(cfg_hist_lo_ratio),
        .a_rd_valid       (a_rd_valid),
        .a_wr_valid       (a_wr_valid),
        .pick_valid       (cp_valid),
        .pick_write       (cp_write),
        .pick_rank        (cp_bank[BANK_W-1]),
        .pick_bg          (cp_bank[BA_W+:BG_W]),
        .last_rank        (last_rank),
        .last_bg          (last_bg),
        .better           (better),
        .sched_table      (sched_table)
    );

    // ------------------------------------------------------------------ stage 2: row pick
    wire rp_valid;
    wire [TYPE_W-1:0] rp_type;
    wire [BANK_W-1:0] rp_bank;
    wire [ADDR_W-1:0] rp_addr;
    wire [PH_W-1:0] rp_phase;
    wire rp_init_ack;
    wire rp_pwr_ack;
    wire rp_from_queue;

    fl_sched_rowpick #(
        .RQ       (RDQ_DEPTH),
        .WQ       (WRQ_DEPTH),
        .BANK_W   (BANK_W),
        .NBANK    (NBANK),
        .ROW_W    (ROW_W),
        .NUM_RANKS(NUM_RANKS)
    ) u_rowpick (
        .rw_valid     (rw_valid),
        .rw_key       (rw_key),
        .rw_bank      (rw_bank),
        .rw_idx       (rw_idx),
        .rq_row       (rq_row),
        .ww_valid     (ww_valid),
        .ww_key       (ww_key),
        .ww_bank      (ww_bank),
        .ww_idx       (ww_idx),
        .ww_rdcls     (ww_rdcls),
        .rw_hiqos     (rw_hiqos),
        .ww_hiqos     (ww_hiqos),
        .wq_row       (wq_row),
        .m_valid      (m_valid),
        .m_type       (m_type),
        .m_pwr        (m_pwr),
        .pwr_req_valid(pwr_req_valid),
        .pwr_req_type (pwr_req_type),
        .pwr_req_rank (pwr_req_rank),
        .i_valid      (i_valid),
        .init_cmd_type(init_cmd_type),
        .init_cmd_bank(init_cmd_bank),
        .init_cmd_addr(init_cmd_addr),
        .bank_open    (bank_open),
        .bank_act_ok  (bank_act_ok),
        .bank_pre_ok  (bank_pre_ok),
        .bank_act_ph  (bank_act_ph),
        .bank_pre_ph  (bank_pre_ph),
        .rank_ref_ok  (rank_ref_ok),
        .rank_mrs_ok  (rank_mrs_ok),
        .rank_zq_ok   (rank_zq_ok),
        .rank_sr_ok   (rank_sr_ok),
        .rank_pd_ok   (rank_pd_ok),
        .bus_col_valid(col_valid_reg),
        .bus_col_bank (col_bank_reg),
        .bus_row_valid(row_valid_reg),
        .bus_row_bank (row_bank_reg),
        .bus_init_ack (init_ack_reg),
        .init_done    (init_done),
        .upd_block    (upd_block),
        .rank_block   (rank_block2),
        .side_wr      (side_wr),
        .last_row_rank(last_row_rank_reg),
        .cp_valid     (cp_valid),
        .cp_phase     (cp_phase),
        .p_row_valid  (rp_valid),
        .p_row_type   (rp_type),
        .p_row_bank   (rp_bank),
        .p_row_addr   (rp_addr),
        .p_row_phase  (rp_phase),
        .p_init_ack   (rp_init_ack),
        .p_pwr_ack    (rp_pwr_ack),
        .p_from_queue (rp_from_queue)
    );

    // ------------------------------------------------------------------ command bus
    wire rp_rank_cmd = (rp_type != `FL_ROW_ACT) && (rp_type != `FL_ROW_PRE);

    always @(posedge clk) begin
        if (rst) begin
            col_valid_reg     <= 1'b0;
            rd_issue_reg      <= 1'b0;
            wr_issue_reg      <= 1'b0;
            row_valid_reg     <= 1'b0;
            init_ack_reg      <= 1'b0;
            pwr_ack_reg       <= 1'b0;
            ev_hit_reg        <= 1'b0;
            ev_miss_reg       <= 1'b0;
            last_row_rank_reg <= 1'b0;
        end else begin
            col_valid_reg <= cp_valid;
            rd_issue_reg  <= cp_valid && !cp_wq;
            wr_issue_reg  <= cp_valid && cp_wq;
            row_valid_reg <= rp_valid;
            init_ack_reg  <= rp_init_ack;
            pwr_ack_reg   <= rp_pwr_ack;
            ev_hit_reg    <= cp_valid && !cp_miss;
            ev_miss_reg   <= cp_valid && cp_miss;
            if (rp_from_queue) begin
                last_row_rank_reg <= rp_bank[BANK_W-1];
            end
        end
    end

    // Payload: loaded with a command, meaningless without one.
    always @(posedge clk) begin
        if (cp_valid) begin
            col_write_reg <= cp_write;
            col_ap_reg    <= cp_ap && cfg_ap_en;
            col_fill_reg  <= cp_fill;
            col_bank_reg  <= cp_bank;
            col_col_reg   <= cp_col;
            col_phase_reg <= cp_phase;
            col_tag_reg   <= cp_tag;
            rd_idx_reg    <= cp_rq_idx;
            wr_idx_reg    <= cp_wq_idx;
        end
        if (rp_valid) begin
            row_rank_cmd_reg <= rp_rank_cmd;
            row_type_reg     <= rp_type;
            row_bank_reg     <= rp_bank;
            row_addr_reg     <= rp_addr;
            row_phase_reg    <= rp_phase;
        end
    end

    assign bus_col_valid    = col_valid_reg;
    assign bus_col_write    = col_write_reg;
    assign bus_col_ap       = col_ap_reg;
    assign bus_col_fill     = col_fill_reg;
    assign bus_col_bank     = col_bank_reg;
    assign bus_col_col      = col_col_reg;
    assign bus_col_phase    = col_phase_reg;
    assign bus_col_tag      = col_tag_reg;
    assign bus_rd_issue     = rd_issue_reg;
    assign bus_rd_idx       = rd_idx_reg;
    assign bus_wr_issue     = wr_issue_reg;
    assign bus_wr_idx       = wr_idx_reg;
    assign bus_row_valid    = row_valid_reg;
    assign bus_row_rank_cmd = row_rank_cmd_reg;
    assign bus_row_type     = row_type_reg;
    assign bus_row_bank     = row_bank_reg;
    assign bus_row_addr     = row_addr_reg;
    assign bus_row_phase    = row_phase_reg;
    assign bus_init_ack     = init_ack_reg;
    assign bus_pwr_ack      = pwr_ack_reg;
    assign bus_ev_hit       = ev_hit_reg;
    assign bus_ev_miss      = ev_miss_reg;

endmodule
