// fl_ddrc_req: requester side of fl_ddrc, on the unit clock: the scrubber and training
// requester, the bandwidth regulators, the read admission, the port arbiter and the read
// reorder buffer. The ROB sits here, beside the arbiter that allocates its lines and the
// requesters it answers; from the command side only the DFI read return (rd_*) comes in, from
// fl_ddrc_queue the forwarded lines (doc/architecture.rst, "Subsystems").
// Latency: the arbiter's grant registers (a_rd_*, a_wr_*) one cycle after a request is
// granted; a ROB line is presented as in fl_rob.
// Handshakes: port requests rd_req/wr_req valid/ready and ROB responses rsp_valid/rsp_ready,
// NUM_PORTS bits each (requester NUM_PORTS, the scrubber, is inside); grants, read returns and
// forwarded lines are strobes, bounded by the credits rdq_credit, wb_credit and fwd_credit.
// Requester buses are flattened, port p at [p*W +: W]; shared payloads (rsp_data...) once.
`include "fl_defs.vh"

module fl_ddrc_req #(
    parameter integer NUM_PORTS  = 6,
    parameter integer AXI_ID_W   = 8,
    parameter integer LADDR_W    = 34,
    parameter integer MAP_W      = 28,
    parameter integer LINE_BYTES = 64,
    parameter integer NUM_RANKS  = 2,
    parameter integer RANK_BITS  = 1,
    parameter integer RDQ_DEPTH  = 32,
    parameter integer ROB_DEPTH  = 64,
    parameter integer POS_W      = 5,
    parameter integer PW_W       = 4,
    // Derived: fl_ddrc passes its own values, checked below.
    parameter integer NREQ       = NUM_PORTS + 1,
    parameter integer ROB_W      = $clog2(ROB_DEPTH)
) (
    input  wire                          unit_clk,
    input  wire                          rst,
    // ---------------------------------------------------------------- configuration
    input  wire                          cfg_scrub_en,
    input  wire [15:0]                   cfg_scrub_interval,
    input  wire [LADDR_W-1:0]            cfg_map_limit,
    input  wire [POS_W-1:0]              cfg_map_rank_pos,
    input  wire [NUM_PORTS*32-1:0]       cfg_bw_rd,
    input  wire [NUM_PORTS*32-1:0]       cfg_bw_wr,
    input  wire [7:0]                    cfg_urgent_grants,
    input  wire [15:0]                   cfg_urgent_window,
    input  wire [NREQ*8-1:0]             cfg_rob_cap,
    input  wire [7:0]                    cfg_urgent_rob_rsv,
    input  wire [7:0]                    cfg_urgent_rdq_rsv,
    input  wire [NREQ*PW_W-1:0]          cfg_arb_weight,
    input  wire                          cfg_arb_qos_en,
    input  wire [7:0]                    cfg_arb_age_limit,
    input  wire                          cfg_sched_qos_en,
    input  wire [3:0]                    cfg_sched_qos_level,
    // ---------------------------------------------------------------- port requests
    input  wire [NUM_PORTS-1:0]          port_rd_req_valid,
    output wire [NUM_PORTS-1:0]          port_rd_req_ready,
    input  wire [NUM_PORTS*LADDR_W-1:0]  port_rd_req_laddr,
    input  wire [NUM_PORTS*AXI_ID_W-1:0] port_rd_req_id,
    input  wire [NUM_PORTS*4-1:0]        port_rd_req_qos,
    input  wire [NUM_PORTS-1:0]          port_rd_req_urgent,
    input  wire [NUM_PORTS*`FL_META_W-1:0] port_rd_req_meta,
    input  wire [NUM_PORTS-1:0]          port_rd_req_decerr,
    input  wire [NUM_PORTS-1:0]          port_wr_req_valid,
    output wire [NUM_PORTS-1:0]          port_wr_req_ready,
    input  wire [NUM_PORTS*LADDR_W-1:0]  port_wr_req_laddr,
    input  wire [NUM_PORTS*4-1:0]        port_wr_req_qos,
    input  wire [NUM_PORTS*8*LINE_BYTES-1:0] port_wr_req_data,
    input  wire [NUM_PORTS*LINE_BYTES-1:0] port_wr_req_strb,
    input  wire [NUM_PORTS-1:0]          port_wr_req_rmw,
    // ---------------------------------------------------------------- ROB responses
    output wire [NUM_PORTS-1:0]          port_rsp_valid,
    input  wire [NUM_PORTS-1:0]          port_rsp_ready,
    output wire [8*LINE_BYTES-1:0]       rsp_data,        // shared payload
    output wire [AXI_ID_W-1:0]           rsp_id,
    output wire [`FL_META_W-1:0]         rsp_meta,
    output wire [7:0]                    rsp_uerr,        // per 64-bit word
    output wire                          rsp_decerr,
    input  wire [NUM_PORTS-1:0]          port_rsp_line_done,
    // ---------------------------------------------------------------- training (init)
    input  wire                          train_req,
    output wire                          train_done,
    output wire [NUM_RANKS-1:0]          train_pass,
    // ---------------------------------------------------------------- grants (queues)
    output wire                          a_rd_valid,
    output wire [LADDR_W-1:0]            a_rd_laddr,
    output wire                          a_rd_decerr,
    output wire                          a_rd_urgent,
    output wire                          a_rd_hiqos,
    output wire [ROB_W-1:0]              a_rd_rob_idx,
    output wire                          a_wr_valid,
    output wire [LADDR_W-1:0]            a_wr_laddr,
    output wire [8*LINE_BYTES-1:0]       a_wr_data,
    output wire [LINE_BYTES-1:0]         a_wr_strb,
    output wire                          a_wr_rmw,
    output wire                          a_wr_hiqos,
    input  wire                          rdq_credit,
    input  wire                          wb_credit,
    input  wire                          wb_idle,         // scrubber: buffer drained
    input  wire                          maint_hold,      // scrubber: no new scrub work
    // ---------------------------------------------------------------- forwarded lines
    input  wire                          fwd_req_valid,   // read-queue releases
    input  wire                          fwd_req_ready,
    input  wire                          fwd_valid,
    input  wire [ROB_W-1:0]              fwd_rob_idx,
    input  wire [8*LINE_BYTES-1:0]       fwd_data,
    input  wire [7:0]                    fwd_uerr,
    output wire                          fwd_credit,
    // ---------------------------------------------------------------- command side
    input  wire                          rd_issue_valid,  // read-queue release
    input  wire                          rd_valid,        // DFI read return
    input  wire [ROB_W-1:0]              rd_rob_idx,
    input  wire [8*LINE_BYTES-1:0]       rd_data,
    input  wire [7:0]                    rd_uerr,
    input  wire                          rd_cerr,
    // ---------------------------------------------------------------- status and events
    output wire                          rob_empty,
    output wire                          scrub_busy,
    output wire [NUM_PORTS-1:0]          bw_ev_rd_grant,
    output wire [NUM_PORTS-1:0]          bw_ev_wr_grant,
    output wire [NUM_PORTS-1:0]          bw_ev_rd_held,
    output wire [NUM_PORTS-1:0]          bw_ev_wr_held
);

    // ------------------------------------------------------------------ derived constants
    localparam integer LINE_W = 8 * LINE_BYTES;
    localparam integer META_W = `FL_META_W;
    localparam integer REQ_W = $clog2(NREQ);

    // ------------------------------------------------------------------ parameter checks
    initial begin
        if (NREQ != NUM_PORTS + 1 || (1 << ROB_W) != ROB_DEPTH) begin
            $error("fl_ddrc_req: NREQ or ROB_W inconsistent with NUM_PORTS, ROB_DEPTH (%m)");
            $finish;
        end
        if (RANK_BITS != ((NUM_RANKS > 1) ? 1 : 0)) begin
            $error("fl_ddrc_req: RANK_BITS must be 1 with two ranks, else 0 (%m)");
            $finish;
        end
        if (LINE_BYTES != 32 && LINE_BYTES != 64) begin
            $error("fl_ddrc_req: LINE_BYTES must be 32 or 64 (%m)");
            $finish;
        end
    end

    // ------------------------------------------------------------------ requester buses
    // Flattened over NREQ requesters: the ports, then the scrubber at index NUM_PORTS.
    wire [NREQ-1:0]               rd_req_valid;
    wire [NREQ-1:0]               rd_req_ready;
    wire [NREQ*LADDR_W-1:0]       rd_req_laddr;
    wire [NREQ*AXI_ID_W-1:0]      rd_req_id;
    wire [NREQ*4-1:0]             rd_req_qos;
    wire [NREQ-1:0]               rd_req_urgent;
    wire [NREQ*META_W-1:0]        rd_req_meta;
    wire [NREQ-1:0]               rd_req_decerr;
    wire [NREQ-1:0]               wr_req_valid;
    wire [NREQ-1:0]               wr_req_ready;
    wire [NREQ*LADDR_W-1:0]       wr_req_laddr;
    wire [NREQ*4-1:0]             wr_req_qos;
    wire [NREQ*LINE_W-1:0]        wr_req_data;
    wire [NREQ*LINE_BYTES-1:0]    wr_req_strb;
    wire [NREQ-1:0]               wr_req_rmw;
    wire [NREQ-1:0]               rsp_valid;
    wire [NREQ-1:0]               rsp_ready;
    wire                          rsp_cerr;
    // A line of requester k left its line buffer (the scrubber takes a line at rsp_valid).
    wire [NREQ-1:0]               rsp_line_done;

    assign rd_req_valid[NUM_PORTS-1:0] = port_rd_req_valid;
    assign rd_req_laddr[NUM_PORTS*LADDR_W-1:0] = port_rd_req_laddr;
    assign rd_req_id[NUM_PORTS*AXI_ID_W-1:0] = port_rd_req_id;
    assign rd_req_qos[NUM_PORTS*4-1:0] = port_rd_req_qos;
    assign rd_req_urgent[NUM_PORTS-1:0] = port_rd_req_urgent;
    assign rd_req_meta[NUM_PORTS*META_W-1:0] = port_rd_req_meta;
    assign rd_req_decerr[NUM_PORTS-1:0] = port_rd_req_decerr;
    assign port_rd_req_ready = rd_req_ready[NUM_PORTS-1:0];
    assign wr_req_valid[NUM_PORTS-1:0] = port_wr_req_valid;
    assign wr_req_laddr[NUM_PORTS*LADDR_W-1:0] = port_wr_req_laddr;
    assign wr_req_qos[NUM_PORTS*4-1:0] = port_wr_req_qos;
    assign wr_req_data[NUM_PORTS*LINE_W-1:0] = port_wr_req_data;
    assign wr_req_strb[NUM_PORTS*LINE_BYTES-1:0] = port_wr_req_strb;
    assign wr_req_rmw[NUM_PORTS-1:0] = port_wr_req_rmw;
    assign port_wr_req_ready = wr_req_ready[NUM_PORTS-1:0];
    assign port_rsp_valid = rsp_valid[NUM_PORTS-1:0];
    assign rsp_ready[NUM_PORTS-1:0] = port_rsp_ready;
    assign rsp_line_done[NUM_PORTS-1:0] = port_rsp_line_done;

    // ------------------------------------------------------------------ grants and ROB
    wire                          rob_alloc_valid;
    wire [ROB_W-1:0]              rob_alloc_idx;
    wire                          rob_alloc;
    wire [REQ_W-1:0]              a_rd_req;
    wire [AXI_ID_W-1:0]           a_rd_id;
    wire [META_W-1:0]             a_rd_meta;
    // The write requester index is not needed past the arbiter: B is answered by the port
    // when the write is committed to the buffer.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [REQ_W-1:0]              a_wr_req;
    /* verilator lint_on UNUSEDSIGNAL */

    // ------------------------------------------------------------------ maintenance requester
    fl_scrub #(
        .LADDR_W        (LADDR_W),
        .MAP_W          (MAP_W),
        .LINE_BYTES     (LINE_BYTES),
        .AXI_ID_W       (AXI_ID_W),
        .NUM_RANKS      (NUM_RANKS),
        .RANK_POS_BITS  (RANK_BITS)
    ) u_scrub (
        .clk            (unit_clk),
        .rst            (rst),
        .cfg_scrub_en   (cfg_scrub_en),
        .cfg_scrub_interval(cfg_scrub_interval),
        .cfg_map_limit  (cfg_map_limit),
        .cfg_map_rank_pos(cfg_map_rank_pos),
        .wb_idle        (wb_idle),
        .maint_hold     (maint_hold),
        .train_req      (train_req),
        .train_done     (train_done),
        .train_pass     (train_pass),
        .rd_req_valid   (rd_req_valid[NUM_PORTS]),
        .rd_req_ready   (rd_req_ready[NUM_PORTS]),
        .rd_req_laddr   (rd_req_laddr[NUM_PORTS*LADDR_W +: LADDR_W]),
        .rd_req_id      (rd_req_id[NUM_PORTS*AXI_ID_W +: AXI_ID_W]),
        .rd_req_qos     (rd_req_qos[NUM_PORTS*4 +: 4]),
        .rd_req_urgent  (rd_req_urgent[NUM_PORTS]),
        .rd_req_meta    (rd_req_meta[NUM_PORTS*META_W +: META_W]),
        .rd_req_decerr  (rd_req_decerr[NUM_PORTS]),
        .wr_req_valid   (wr_req_valid[NUM_PORTS]),
        .wr_req_ready   (wr_req_ready[NUM_PORTS]),
        .wr_req_laddr   (wr_req_laddr[NUM_PORTS*LADDR_W +: LADDR_W]),
        .wr_req_qos     (wr_req_qos[NUM_PORTS*4 +: 4]),
        .wr_req_data    (wr_req_data[NUM_PORTS*LINE_W +: LINE_W]),
        .wr_req_strb    (wr_req_strb[NUM_PORTS*LINE_BYTES +: LINE_BYTES]),
        .wr_req_rmw     (wr_req_rmw[NUM_PORTS]),
        .rsp_valid      (rsp_valid[NUM_PORTS]),
        .rsp_ready      (rsp_ready[NUM_PORTS]),
        .rsp_data       (rsp_data),
        .rsp_uerr       (rsp_uerr),
        .rsp_cerr       (rsp_cerr),
        .scrub_busy     (scrub_busy)
    );

    assign rsp_line_done[NUM_PORTS] = rsp_valid[NUM_PORTS];

    // ------------------------------------------------------------------ port arbiter
    // Urgent budget (fl_arb_bw) on the ports' urgent flags; read admission: ROB line caps per
    // requester and the urgent reserves, a read that is not admitted does not reach the
    // arbiter's pick; bandwidth regulators (fl_arb_bw) on the admitted reads and the writes.
    // A read held by the admission or by its regulator waits at the pick (arb_rd_wait): it
    // keeps its aging state.
    wire [NREQ-1:0]               rd_urgent_bud;
    wire [NREQ-1:0]               adm_rd_valid;
    wire [NREQ-1:0]               adm_rd_urgent;
    wire [NREQ-1:0]               reg_rd_valid;
    wire [NREQ-1:0]               reg_rd_wait;
    wire [NREQ-1:0]               arb_rd_wait = reg_rd_wait | (rd_req_valid & ~adm_rd_valid);
    wire [NREQ-1:0]               reg_wr_valid;
    wire [NREQ-1:0]               reg_wr_wait;

    fl_arb_bw #(
        .NREQ           (NREQ),
        .NUM_PORTS      (NUM_PORTS),
        .LINE_BYTES     (LINE_BYTES)
    ) u_bw (
        .clk            (unit_clk),
        .rst            (rst),
        .cfg_bw_rd      (cfg_bw_rd),
        .cfg_bw_wr      (cfg_bw_wr),
        .cfg_urgent_grants(cfg_urgent_grants),
        .cfg_urgent_window(cfg_urgent_window),
        .rd_req_valid   (rd_req_valid),
        .rd_req_urgent  (rd_req_urgent),
        .rd_urgent_bud  (rd_urgent_bud),
        .adm_rd_valid   (adm_rd_valid),
        .adm_rd_urgent  (adm_rd_urgent),
        .rd_reg_valid   (reg_rd_valid),
        .rd_reg_wait    (reg_rd_wait),
        .rd_req_ready   (rd_req_ready),
        .wr_req_valid   (wr_req_valid),
        .wr_reg_valid   (reg_wr_valid),
        .wr_reg_wait    (reg_wr_wait),
        .wr_req_ready   (wr_req_ready),
        .ev_rd_grant    (bw_ev_rd_grant),
        .ev_wr_grant    (bw_ev_wr_grant),
        .ev_rd_held     (bw_ev_rd_held),
        .ev_wr_held     (bw_ev_wr_held)
    );

    fl_arb_admit #(
        .NREQ           (NREQ),
        .ROB_DEPTH      (ROB_DEPTH),
        .RDQ_DEPTH      (RDQ_DEPTH)
    ) u_admit (
        .clk            (unit_clk),
        .rst            (rst),
        .cfg_rob_cap    (cfg_rob_cap),
        .cfg_urgent_rob_rsv(cfg_urgent_rob_rsv),
        .cfg_urgent_rdq_rsv(cfg_urgent_rdq_rsv),
        .rd_req_valid   (rd_req_valid),
        .rd_req_urgent  (rd_urgent_bud),
        .rd_req_decerr  (rd_req_decerr),
        .rd_req_ready   (rd_req_ready),
        .rob_rel        (rsp_valid),
        .line_done      (rsp_line_done),
        .rdq_rel_dram   (rd_issue_valid),
        .rdq_rel_fwd    (fwd_req_valid && fwd_req_ready),
        .adm_rd_valid   (adm_rd_valid),
        .adm_rd_urgent  (adm_rd_urgent)
    );

    fl_arb #(
        .NREQ           (NREQ),
        .LADDR_W        (LADDR_W),
        .AXI_ID_W       (AXI_ID_W),
        .META_W         (META_W),
        .LINE_W         (LINE_W),
        .LINE_BYTES     (LINE_BYTES),
        .ROB_W          (ROB_W),
        .PW_W           (PW_W)
    ) u_arb (
        .clk            (unit_clk),
        .rst            (rst),
        .cfg_arb_weight (cfg_arb_weight),
        .cfg_arb_qos_en (cfg_arb_qos_en),
        .cfg_arb_age_limit(cfg_arb_age_limit),
        .cfg_sched_qos_en(cfg_sched_qos_en),
        .cfg_sched_qos_level(cfg_sched_qos_level),
        .rd_req_valid   (reg_rd_valid),
        .rd_req_ready   (rd_req_ready),
        .rd_req_laddr   (rd_req_laddr),
        .rd_req_id      (rd_req_id),
        .rd_req_qos     (rd_req_qos),
        .rd_req_urgent  (adm_rd_urgent),
        .rd_req_meta    (rd_req_meta),
        .rd_req_decerr  (rd_req_decerr),
        .rd_req_wait    (arb_rd_wait),
        .wr_req_valid   (reg_wr_valid),
        .wr_req_ready   (wr_req_ready),
        .wr_req_laddr   (wr_req_laddr),
        .wr_req_qos     (wr_req_qos),
        .wr_req_data    (wr_req_data),
        .wr_req_strb    (wr_req_strb),
        .wr_req_rmw     (wr_req_rmw),
        .wr_req_wait    (reg_wr_wait),
        .rob_alloc_valid(rob_alloc_valid),
        .rob_alloc_idx  (rob_alloc_idx),
        .rob_alloc      (rob_alloc),
        .rdq_credit     (rdq_credit),
        .wb_credit      (wb_credit),
        .a_rd_valid     (a_rd_valid),
        .a_rd_req       (a_rd_req),
        .a_rd_laddr     (a_rd_laddr),
        .a_rd_id        (a_rd_id),
        .a_rd_meta      (a_rd_meta),
        .a_rd_decerr    (a_rd_decerr),
        .a_rd_urgent    (a_rd_urgent),
        .a_rd_hiqos     (a_rd_hiqos),
        .a_rd_rob_idx   (a_rd_rob_idx),
        .a_wr_valid     (a_wr_valid),
        .a_wr_req       (a_wr_req),
        .a_wr_laddr     (a_wr_laddr),
        .a_wr_data      (a_wr_data),
        .a_wr_strb      (a_wr_strb),
        .a_wr_rmw       (a_wr_rmw),
        .a_wr_hiqos     (a_wr_hiqos)
    );


    // ------------------------------------------------------------------ read reorder buffer
    fl_rob #(
        .DEPTH          (ROB_DEPTH),
        .NREQ           (NREQ),
        .AXI_ID_W       (AXI_ID_W),
        .META_W         (META_W),
        .LINE_W         (LINE_W)
    ) u_rob (
        .clk            (unit_clk),
        .rst            (rst),
        .rob_alloc_valid(rob_alloc_valid),
        .rob_alloc_idx  (rob_alloc_idx),
        .rob_alloc      (rob_alloc),
        .a_rd_valid     (a_rd_valid),
        .a_rd_req       (a_rd_req),
        .a_rd_id        (a_rd_id),
        .a_rd_meta      (a_rd_meta),
        .a_rd_decerr    (a_rd_decerr),
        .a_rd_rob_idx   (a_rd_rob_idx),
        .rd_valid       (rd_valid),
        .rd_rob_idx     (rd_rob_idx),
        .rd_data        (rd_data),
        .rd_uerr        (rd_uerr),
        .rd_cerr        (rd_cerr),
        .fwd_valid      (fwd_valid),
        .fwd_rob_idx    (fwd_rob_idx),
        .fwd_data       (fwd_data),
        .fwd_uerr       (fwd_uerr),
        .fwd_credit     (fwd_credit),
        .rsp_valid      (rsp_valid),
        .rsp_ready      (rsp_ready),
        .rsp_data       (rsp_data),
        .rsp_id         (rsp_id),
        .rsp_meta       (rsp_meta),
        .rsp_uerr       (rsp_uerr),
        .rsp_decerr     (rsp_decerr),
        .rsp_cerr       (rsp_cerr),
        .rob_empty      (rob_empty)
    );


endmodule
