// fl_ddrc_queue: queue side of fl_ddrc, on the unit clock: the read and write address mappers
// behind the arbiter's grant registers, the write data buffer (read check and forward, line
// allocation and merge, drain and fill) and the read and write transaction queues, whose entry
// state the command side's scheduler reads (rq_*, wq_*).
// Latency: grant register to a read-queue entry in three cycles (mapper, buffer read check,
// queue write); to a write-queue entry likewise (mapper, buffer line allocation, queue write).
// Handshakes: grants a_rd_valid / a_wr_valid are strobes bounded by rdq_credit / wb_credit;
// forwards fwd_req_valid/fwd_req_ready, then fwd_valid bounded by fwd_credit; the command bus,
// issue strobes, drain and fill from the command side have no back-pressure.
`include "fl_defs.vh"

module fl_ddrc_queue #(
    parameter integer LADDR_W    = 34,
    parameter integer MAP_W      = 28,
    parameter integer LINE_BYTES = 64,
    parameter integer NUM_RANKS  = 2,
    parameter integer RANK_BITS  = 1,
    parameter integer BG_W       = 2,
    parameter integer BA_W       = 2,
    parameter integer ROW_W      = 16,
    parameter integer COL_W      = 10,
    parameter integer RDQ_DEPTH  = 32,
    parameter integer WB_LINES   = 32,
    parameter integer ROB_DEPTH  = 64,
    parameter integer POS_W      = 5,
    // Derived: fl_ddrc passes its own values, checked below.
    parameter integer BANK_W     = 1 + BG_W + BA_W,
    parameter integer NBANK      = 1 << BANK_W,
    parameter integer ROB_W      = $clog2(ROB_DEPTH),
    parameter integer WB_W       = $clog2(WB_LINES),
    parameter integer RDQ_W      = $clog2(RDQ_DEPTH)
) (
    input  wire                          unit_clk,
    input  wire                          rst,
    // ---------------------------------------------------------------- configuration
    input  wire [POS_W-1:0]              cfg_map_rank_pos,
    input  wire [POS_W-1:0]              cfg_map_bg_pos,
    input  wire [POS_W-1:0]              cfg_map_ba_pos,
    input  wire [POS_W-1:0]              cfg_map_row_pos,
    input  wire [POS_W-1:0]              cfg_map_col_pos,
    input  wire                          cfg_map_bg_xor_en,
    input  wire [POS_W-1:0]              cfg_map_bg_xor_pos,
    input  wire [4:0]                    cfg_map_row_w,
    input  wire [3:0]                    cfg_map_col_w,
    input  wire                          cfg_ecc_en,
    // ---------------------------------------------------------------- grants (arbiter)
    input  wire                          a_rd_valid,
    input  wire [LADDR_W-1:0]            a_rd_laddr,
    input  wire                          a_rd_decerr,
    input  wire                          a_rd_urgent,
    input  wire                          a_rd_hiqos,
    input  wire [ROB_W-1:0]              a_rd_rob_idx,
    input  wire                          a_wr_valid,
    input  wire [LADDR_W-1:0]            a_wr_laddr,
    input  wire [8*LINE_BYTES-1:0]       a_wr_data,
    input  wire [LINE_BYTES-1:0]         a_wr_strb,
    input  wire                          a_wr_rmw,
    input  wire                          a_wr_hiqos,
    output wire                          rdq_credit,
    output wire                          wb_credit,
    // ---------------------------------------------------------------- forwarded lines (ROB)
    output wire                          fwd_req_valid,
    output wire                          fwd_req_ready,
    output wire                          fwd_valid,
    output wire [ROB_W-1:0]              fwd_rob_idx,
    output wire [8*LINE_BYTES-1:0]       fwd_data,
    output wire [7:0]                    fwd_uerr,
    input  wire                          fwd_credit,
    // ---------------------------------------------------------------- read queue export
    output wire [RDQ_DEPTH-1:0]          rq_valid,
    output wire [RDQ_DEPTH*BANK_W-1:0]   rq_bank,
    output wire [RDQ_DEPTH*ROW_W-1:0]    rq_row,
    output wire [RDQ_DEPTH*COL_W-1:0]    rq_col,
    output wire [RDQ_DEPTH*ROB_W-1:0]    rq_tag,
    output wire [RDQ_DEPTH-1:0]          rq_hit,
    output wire [RDQ_DEPTH-1:0]          rq_urgent,
    output wire [RDQ_DEPTH-1:0]          rq_hiqos,
    output wire [RDQ_DEPTH*RDQ_DEPTH-1:0] rq_older,
    output wire [RDQ_DEPTH-1:0]          rq_act_hit,
    output wire                          rq_alloc_hit,
    output wire [BANK_W-1:0]             rq_alloc_bank,   // bank of the entry written now
    // ---------------------------------------------------------------- write queue export
    output wire [WB_LINES-1:0]           wq_valid,
    output wire [WB_LINES*BANK_W-1:0]    wq_bank,
    output wire [WB_LINES*ROW_W-1:0]     wq_row,
    output wire [WB_LINES*COL_W-1:0]     wq_col,
    output wire [WB_LINES-1:0]           wq_hit,
    output wire [WB_LINES-1:0]           wq_block,
    output wire [WB_LINES-1:0]           wq_fill,
    output wire [WB_LINES-1:0]           wq_fill_rd,
    output wire [WB_LINES-1:0]           wq_hiqos,
    output wire [WB_LINES*WB_LINES-1:0]  wq_older,
    output wire [WB_LINES-1:0]           wq_act_hit,
    output wire                          wq_alloc_hit,
    output wire [BANK_W-1:0]             wq_alloc_bank,   // bank of the entry written now
    output wire [WB_W:0]                 wrq_count,
    output wire [NUM_RANKS-1:0]          rank_pend,       // work queued per rank
    // ---------------------------------------------------------------- command side
    input  wire [NBANK-1:0]              bank_open,
    input  wire [NBANK*ROW_W-1:0]        bank_row,
    input  wire                          cmd_col_valid,
    input  wire                          cmd_col_ap,
    input  wire [BANK_W-1:0]             cmd_col_bank,
    input  wire                          cmd_row_valid,
    input  wire [`FL_ROW_TYPE_W-1:0]     cmd_row_type,
    input  wire [BANK_W-1:0]             cmd_row_bank,
    input  wire [`FL_DFI_ADDR_W-1:0]     cmd_row_addr,
    input  wire                          rd_issue_valid,
    input  wire [RDQ_W-1:0]              rd_issue_idx,
    input  wire                          wr_issue_valid,
    input  wire [WB_W-1:0]               wr_issue_idx,
    input  wire                          wr_issue_fill,
    // ---------------------------------------------------------------- DFI datapath
    input  wire                          drain_req_valid,
    input  wire [WB_W-1:0]               drain_req_line,
    output wire                          drain_rsp_valid,
    output wire [8*LINE_BYTES-1:0]       drain_rsp_data,
    output wire [LINE_BYTES-1:0]         drain_rsp_strb,
    output wire [7:0]                    drain_rsp_poison,
    input  wire                          fill_valid,
    input  wire [WB_W-1:0]               fill_line,
    input  wire [8*LINE_BYTES-1:0]       fill_data,
    input  wire [7:0]                    fill_uerr,
    // ---------------------------------------------------------------- status and events
    output wire                          rdq_empty,
    output wire                          wrq_empty,
    output wire                          wb_idle,
    output wire                          wb_poison_ev
);

    // ------------------------------------------------------------------ derived constants
    localparam integer LINE_W = 8 * LINE_BYTES;
    localparam integer RANK_W = 1;
    // Read pipeline user field through the read mapper and the buffer's read check:
    // {hiqos, urgent, decerr, rob_idx}.
    localparam integer RM_USER_W = 3 + ROB_W;
    // Write pipeline user field through the write mapper: {hiqos, rmw, strb, data}.
    localparam integer WM_USER_W = 2 + LINE_BYTES + LINE_W;
    // Fields the buffer passes through with a read check / a write: {bank, row, col} + user
    // (writes: the high-QoS flag).
    localparam integer ADDR_F_W = BANK_W + ROW_W + COL_W;
    localparam integer RC_USER_W = ADDR_F_W + RM_USER_W;
    localparam integer WI_USER_W = ADDR_F_W + 1;

    // ------------------------------------------------------------------ parameter checks
    initial begin
        if (BANK_W != RANK_W + BG_W + BA_W || NBANK != (1 << BANK_W)) begin
            $error("fl_ddrc_queue: BANK_W or NBANK inconsistent with the geometry (%m)");
            $finish;
        end
        if ((1 << ROB_W) != ROB_DEPTH || (1 << WB_W) != WB_LINES || (1 << RDQ_W) != RDQ_DEPTH) begin
            $error("fl_ddrc_queue: ROB_W, WB_W, RDQ_W must be log2 of the depths (%m)");
            $finish;
        end
        if (RANK_BITS != ((NUM_RANKS > 1) ? 1 : 0)) begin
            $error("fl_ddrc_queue: RANK_BITS must be 1 with two ranks, else 0 (%m)");
            $finish;
        end
        if (LINE_BYTES != 32 && LINE_BYTES != 64) begin
            $error("fl_ddrc_queue: LINE_BYTES must be 32 or 64 (%m)");
            $finish;
        end
    end

    // ------------------------------------------------------------------ internal buses
    // Mapped requests.
    wire                          mr_valid;
    wire [LADDR_W-1:0]            mr_laddr;
    wire [RM_USER_W-1:0]          mr_user;
    wire [RANK_W-1:0]             mr_rank;
    wire [BG_W-1:0]               mr_bg;
    wire [BA_W-1:0]               mr_ba;
    wire [ROW_W-1:0]              mr_row;
    wire [COL_W-1:0]              mr_col;
    wire                          mw_valid;
    wire [LADDR_W-1:0]            mw_laddr;
    wire [WM_USER_W-1:0]          mw_user;
    wire [RANK_W-1:0]             mw_rank;
    wire [BG_W-1:0]               mw_bg;
    wire [BA_W-1:0]               mw_ba;
    wire [ROW_W-1:0]              mw_row;
    wire [COL_W-1:0]              mw_col;

    // Write data buffer.
    wire                          rco_valid;
    wire [RC_USER_W-1:0]          rco_user;
    wire                          rco_fwd;
    wire [WB_W-1:0]               rco_line;
    wire                          wao_valid;
    wire [WB_W-1:0]               wao_line;
    wire [WI_USER_W-1:0]          wao_user;
    wire                          wao_prev_valid;
    wire [WB_W-1:0]               wao_prev_line;
    wire [WB_LINES-1:0]           wb_need_fill;
    wire [WB_LINES-1:0]           wb_fwd_ok;
    wire [WB_W-1:0]               fwd_req_line;
    wire [ROB_W-1:0]              fwd_req_rob_idx;
    wire [WB_LINES-1:0]           rdq_line_ref;

    // Queues.
    wire [RDQ_W-1:0]              rdq_alloc_idx;
    wire [NUM_RANKS-1:0]          rdq_rank_pend;
    wire [NUM_RANKS-1:0]          wrq_rank_pend;

    assign rank_pend = rdq_rank_pend | wrq_rank_pend;
    assign rq_alloc_bank = rco_user[RC_USER_W-1 -: BANK_W];
    assign wq_alloc_bank = wao_user[WI_USER_W-1 -: BANK_W];

    // ------------------------------------------------------------------ address mappers
    fl_addr_map #(
        .LADDR_W        (LADDR_W),
        .MAP_W          (MAP_W),
        .RANK_BITS      (RANK_BITS),
        .BG_W           (BG_W),
        .BA_W           (BA_W),
        .ROW_W          (ROW_W),
        .COL_W          (COL_W),
        .POS_W          (POS_W),
        .USER_W         (RM_USER_W)
    ) u_map_rd (
        .clk            (unit_clk),
        .rst            (rst),
        .cfg_map_rank_pos(cfg_map_rank_pos),
        .cfg_map_bg_pos (cfg_map_bg_pos),
        .cfg_map_ba_pos (cfg_map_ba_pos),
        .cfg_map_row_pos(cfg_map_row_pos),
        .cfg_map_col_pos(cfg_map_col_pos),
        .cfg_map_bg_xor_en(cfg_map_bg_xor_en),
        .cfg_map_bg_xor_pos(cfg_map_bg_xor_pos),
        .cfg_map_row_w  (cfg_map_row_w),
        .cfg_map_col_w  (cfg_map_col_w),
        .s_valid        (a_rd_valid),
        .s_laddr        (a_rd_laddr),
        .s_user         ({a_rd_hiqos, a_rd_urgent, a_rd_decerr, a_rd_rob_idx}),
        .m_valid        (mr_valid),
        .m_laddr        (mr_laddr),
        .m_user         (mr_user),
        .m_rank         (mr_rank),
        .m_bg           (mr_bg),
        .m_ba           (mr_ba),
        .m_row          (mr_row),
        .m_col          (mr_col)
    );

    fl_addr_map #(
        .LADDR_W        (LADDR_W),
        .MAP_W          (MAP_W),
        .RANK_BITS      (RANK_BITS),
        .BG_W           (BG_W),
        .BA_W           (BA_W),
        .ROW_W          (ROW_W),
        .COL_W          (COL_W),
        .POS_W          (POS_W),
        .USER_W         (WM_USER_W)
    ) u_map_wr (
        .clk            (unit_clk),
        .rst            (rst),
        .cfg_map_rank_pos(cfg_map_rank_pos),
        .cfg_map_bg_pos (cfg_map_bg_pos),
        .cfg_map_ba_pos (cfg_map_ba_pos),
        .cfg_map_row_pos(cfg_map_row_pos),
        .cfg_map_col_pos(cfg_map_col_pos),
        .cfg_map_bg_xor_en(cfg_map_bg_xor_en),
        .cfg_map_bg_xor_pos(cfg_map_bg_xor_pos),
        .cfg_map_row_w  (cfg_map_row_w),
        .cfg_map_col_w  (cfg_map_col_w),
        .s_valid        (a_wr_valid),
        .s_laddr        (a_wr_laddr),
        .s_user         ({a_wr_hiqos, a_wr_rmw, a_wr_strb, a_wr_data}),
        .m_valid        (mw_valid),
        .m_laddr        (mw_laddr),
        .m_user         (mw_user),
        .m_rank         (mw_rank),
        .m_bg           (mw_bg),
        .m_ba           (mw_ba),
        .m_row          (mw_row),
        .m_col          (mw_col)
    );

    // ------------------------------------------------------------------ write data buffer
    fl_wbuf #(
        .LADDR_W        (LADDR_W),
        .LINE_BYTES     (LINE_BYTES),
        .WB_LINES       (WB_LINES),
        .ROB_W          (ROB_W),
        .RC_USER_W      (RC_USER_W),
        .WI_USER_W      (WI_USER_W)
    ) u_wbuf (
        .clk            (unit_clk),
        .rst            (rst),
        .cfg_ecc_en     (cfg_ecc_en),
        .a_wr_valid     (a_wr_valid),
        .rc_valid       (mr_valid && !mr_user[ROB_W]),
        .rc_laddr       (mr_laddr),
        .rc_user        ({mr_rank, mr_bg, mr_ba, mr_row, mr_col, mr_user}),
        .rco_valid      (rco_valid),
        .rco_user       (rco_user),
        .rco_fwd        (rco_fwd),
        .rco_line       (rco_line),
        .wi_valid       (mw_valid),
        .wi_laddr       (mw_laddr),
        .wi_data        (mw_user[LINE_W-1:0]),
        .wi_strb        (mw_user[LINE_W +: LINE_BYTES]),
        .wi_rmw         (mw_user[LINE_W+LINE_BYTES]),
        .wi_user        ({mw_rank, mw_bg, mw_ba, mw_row, mw_col,
                          mw_user[LINE_W+LINE_BYTES+1]}),
        .wao_valid      (wao_valid),
        .wao_line       (wao_line),
        .wao_user       (wao_user),
        .wao_prev_valid (wao_prev_valid),
        .wao_prev_line  (wao_prev_line),
        .wb_credit      (wb_credit),
        .wb_need_fill   (wb_need_fill),
        .wb_fwd_ok      (wb_fwd_ok),
        .wb_idle        (wb_idle),
        .wb_poison_ev   (wb_poison_ev),
        .rdq_line_ref   (rdq_line_ref),
        .drain_req_valid(drain_req_valid),
        .drain_req_line (drain_req_line),
        .drain_rsp_valid(drain_rsp_valid),
        .drain_rsp_data (drain_rsp_data),
        .drain_rsp_strb (drain_rsp_strb),
        .drain_rsp_poison(drain_rsp_poison),
        .fill_valid     (fill_valid),
        .fill_line      (fill_line),
        .fill_data      (fill_data),
        .fill_uerr      (fill_uerr),
        .fill_issue_valid(wr_issue_valid && wr_issue_fill),
        .fill_issue_line(wr_issue_idx),
        .fwd_req_valid  (fwd_req_valid),
        .fwd_req_ready  (fwd_req_ready),
        .fwd_req_line   (fwd_req_line),
        .fwd_req_rob_idx(fwd_req_rob_idx),
        .fwd_credit     (fwd_credit),
        .fwd_valid      (fwd_valid),
        .fwd_rob_idx    (fwd_rob_idx),
        .fwd_data       (fwd_data),
        .fwd_uerr       (fwd_uerr)
    );

    // ------------------------------------------------------------------ transaction queues
    // rco_user = {bank, row, col, urgent, decerr, rob_idx}; DECERR pieces never reach the
    // buffer's read check (rc_valid is gated above), so rco never carries one.
    fl_rdq #(
        .DEPTH          (RDQ_DEPTH),
        .BANK_W         (BANK_W),
        .NBANK          (NBANK),
        .ROW_W          (ROW_W),
        .COL_W          (COL_W),
        .ROB_W          (ROB_W),
        .WB_LINES       (WB_LINES),
        .NUM_RANKS      (NUM_RANKS)
    ) u_rdq (
        .clk            (unit_clk),
        .rst            (rst),
        .a_rd_valid     (a_rd_valid),
        .a_rd_decerr    (a_rd_decerr),
        .rdq_credit     (rdq_credit),
        .in_valid       (rco_valid),
        .in_bank        (rco_user[RC_USER_W-1 -: BANK_W]),
        .in_row         (rco_user[RM_USER_W+COL_W +: ROW_W]),
        .in_col         (rco_user[RM_USER_W +: COL_W]),
        .in_rob_idx     (rco_user[ROB_W-1:0]),
        .in_urgent      (rco_user[ROB_W+1]),
        .in_hiqos       (rco_user[ROB_W+2]),
        .in_fwd         (rco_fwd),
        .in_line        (rco_line),
        .rdq_alloc_idx  (rdq_alloc_idx),
        .bank_open      (bank_open),
        .bank_row       (bank_row),
        .cmd_col_valid  (cmd_col_valid),
        .cmd_col_ap     (cmd_col_ap),
        .cmd_col_bank   (cmd_col_bank),
        .cmd_row_valid  (cmd_row_valid),
        .cmd_row_type   (cmd_row_type),
        .cmd_row_bank   (cmd_row_bank),
        .cmd_row_addr   (cmd_row_addr),
        .q_valid        (rq_valid),
        .q_bank         (rq_bank),
        .q_row          (rq_row),
        .q_col          (rq_col),
        .q_tag          (rq_tag),
        .q_hit          (rq_hit),
        .q_urgent       (rq_urgent),
        .q_hiqos        (rq_hiqos),
        .q_older        (rq_older),
        .q_act_hit      (rq_act_hit),
        .q_alloc_hit    (rq_alloc_hit),
        .rd_issue_valid (rd_issue_valid),
        .rd_issue_idx   (rd_issue_idx),
        .wb_fwd_ok      (wb_fwd_ok),
        .fwd_req_valid  (fwd_req_valid),
        .fwd_req_ready  (fwd_req_ready),
        .fwd_req_line   (fwd_req_line),
        .fwd_req_rob_idx(fwd_req_rob_idx),
        .rdq_line_ref   (rdq_line_ref),
        .rdq_rank_pend  (rdq_rank_pend),
        .rdq_empty      (rdq_empty)
    );

    fl_wrq #(
        .DEPTH          (WB_LINES),
        .BANK_W         (BANK_W),
        .NBANK          (NBANK),
        .ROW_W          (ROW_W),
        .COL_W          (COL_W),
        .RDQ_DEPTH      (RDQ_DEPTH),
        .NUM_RANKS      (NUM_RANKS)
    ) u_wrq (
        .clk            (unit_clk),
        .rst            (rst),
        .in_valid       (wao_valid),
        .in_idx         (wao_line),
        .in_bank        (wao_user[WI_USER_W-1 -: BANK_W]),
        .in_row         (wao_user[1+COL_W +: ROW_W]),
        .in_col         (wao_user[1 +: COL_W]),
        .in_prev_valid  (wao_prev_valid),
        .in_hiqos       (wao_user[0]),
        .in_prev_idx    (wao_prev_line),
        .rd_in_valid    (rco_valid && !rco_fwd),
        .rd_in_idx      (rdq_alloc_idx),
        .rd_in_bank     (rco_user[RC_USER_W-1 -: BANK_W]),
        .rd_in_row      (rco_user[RM_USER_W+COL_W +: ROW_W]),
        .rd_in_col      (rco_user[RM_USER_W +: COL_W]),
        .rq_valid       (rq_valid),
        .rq_bank        (rq_bank),
        .rq_row         (rq_row),
        .rq_col         (rq_col),
        .rd_issue_valid (rd_issue_valid),
        .rd_issue_idx   (rd_issue_idx),
        .wb_need_fill   (wb_need_fill),
        .rd_wait_line   (rdq_line_ref),
        .bank_open      (bank_open),
        .bank_row       (bank_row),
        .cmd_col_valid  (cmd_col_valid),
        .cmd_col_ap     (cmd_col_ap),
        .cmd_col_bank   (cmd_col_bank),
        .cmd_row_valid  (cmd_row_valid),
        .cmd_row_type   (cmd_row_type),
        .cmd_row_bank   (cmd_row_bank),
        .cmd_row_addr   (cmd_row_addr),
        .q_valid        (wq_valid),
        .q_bank         (wq_bank),
        .q_row          (wq_row),
        .q_col          (wq_col),
        .q_hit          (wq_hit),
        .q_block        (wq_block),
        .q_fill         (wq_fill),
        .q_fill_rd      (wq_fill_rd),
        .q_hiqos        (wq_hiqos),
        .q_older        (wq_older),
        .q_act_hit      (wq_act_hit),
        .q_alloc_hit    (wq_alloc_hit),
        .wr_issue_valid (wr_issue_valid),
        .wr_issue_idx   (wr_issue_idx),
        .wr_issue_fill  (wr_issue_fill),
        .wrq_count      (wrq_count),
        .wrq_rank_pend  (wrq_rank_pend),
        .wrq_empty      (wrq_empty)
    );


endmodule
