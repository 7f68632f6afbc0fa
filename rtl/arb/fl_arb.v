// fl_arb: port arbiter. Two independent arbiters (fl_arb_pick), one for read pieces and one for
// write pieces, each granting at most one piece per cycle among NREQ requesters (the AXI ports,
// then the maintenance requester).
// Handshakes: rd_req_valid/rd_req_ready and wr_req_valid/wr_req_ready per requester, AXI style
// (valid does not depend on ready); ready is the combinational grant. A read is granted only
// with rob_alloc_valid (rob_alloc then takes ROB entry rob_alloc_idx in the same cycle) and,
// unless it is DECERR (it never enters the read queue), rdq_credit; a write only with
// wb_credit. rd_req_wait / wr_req_wait: requesters held back by the read admission or a
// bandwidth regulator (their valid is low here); like reads held by the read-queue credit,
// they keep their aging state.
// Latency: one cycle. A grant in cycle t is on a_rd_*/a_wr_* in cycle t+1, valid for one cycle;
// the grant register order is the ordering point of the request path (a read and a write
// granted in the same cycle: the read is older).
// Policy per direction: urgent reads, then aged requesters, then the highest QoS class when
// cfg_arb_qos_en, with weighted round robin (cfg_arb_weight) and a pointer per class.
// Timing: the pick uses registered policy state, the requests and the read-queue credit (a
// register compare, it masks the non-DECERR reads); the ROB offer and the write-buffer credit
// only gate the grant. The payload is an AND-OR mux by the one-hot pick into enable-only
// registers. The payload carries the scheduler's high-QoS flag (cfg_sched_qos_en and AxQOS >=
// cfg_sched_qos_level), formed per requester before the mux.
module fl_arb #(
    parameter integer NREQ       = 7,
    parameter integer LADDR_W    = 34,
    parameter integer AXI_ID_W   = 8,
    parameter integer META_W     = 17,
    parameter integer LINE_W     = 512,
    parameter integer LINE_BYTES = 64,
    parameter integer ROB_W      = 6,
    parameter integer PW_W       = 4
) (
    input  wire                         clk,
    input  wire                         rst,
    // ---------------------------------------------------------------- configuration
    input  wire [        NREQ*PW_W-1:0] cfg_arb_weight,
    input  wire                         cfg_arb_qos_en,
    input  wire [                  7:0] cfg_arb_age_limit,
    input  wire                         cfg_sched_qos_en,
    input  wire [                  3:0] cfg_sched_qos_level,
    // ---------------------------------------------------------------- read pieces, per requester
    input  wire [             NREQ-1:0] rd_req_valid,
    output wire [             NREQ-1:0] rd_req_ready,
    input  wire [     NREQ*LADDR_W-1:0] rd_req_laddr,
    input  wire [    NREQ*AXI_ID_W-1:0] rd_req_id,
    input  wire [           NREQ*4-1:0] rd_req_qos,
    input  wire [             NREQ-1:0] rd_req_urgent,
    input  wire [      NREQ*META_W-1:0] rd_req_meta,
    input  wire [             NREQ-1:0] rd_req_decerr,
    input  wire [             NREQ-1:0] rd_req_wait,
    // ---------------------------------------------------------------- write pieces, per requester
    input  wire [             NREQ-1:0] wr_req_valid,
    output wire [             NREQ-1:0] wr_req_ready,
    input  wire [     NREQ*LADDR_W-1:0] wr_req_laddr,
    input  wire [           NREQ*4-1:0] wr_req_qos,
    input  wire [      NREQ*LINE_W-1:0] wr_req_data,
    input  wire [  NREQ*LINE_BYTES-1:0] wr_req_strb,
    input  wire [             NREQ-1:0] wr_req_rmw,
    input  wire [             NREQ-1:0] wr_req_wait,
    // ---------------------------------------------------------------- ROB allocation, credits
    input  wire                         rob_alloc_valid,
    input  wire [            ROB_W-1:0] rob_alloc_idx,
    output wire                         rob_alloc,
    input  wire                         rdq_credit,
    input  wire                         wb_credit,
    // ---------------------------------------------------------------- read grant register
    output wire                         a_rd_valid,
    output wire [   $clog2(NREQ) - 1:0] a_rd_req,
    output wire [          LADDR_W-1:0] a_rd_laddr,
    output wire [         AXI_ID_W-1:0] a_rd_id,
    output wire [           META_W-1:0] a_rd_meta,
    output wire                         a_rd_decerr,
    output wire                         a_rd_urgent,
    output wire                         a_rd_hiqos,
    output wire [            ROB_W-1:0] a_rd_rob_idx,
    // ---------------------------------------------------------------- write grant register
    output wire                         a_wr_valid,
    output wire [   $clog2(NREQ) - 1:0] a_wr_req,
    output wire [          LADDR_W-1:0] a_wr_laddr,
    output wire [           LINE_W-1:0] a_wr_data,
    output wire [       LINE_BYTES-1:0] a_wr_strb,
    output wire                         a_wr_rmw,
    output wire                         a_wr_hiqos
);

    localparam integer REQ_W = $clog2(NREQ);

    // Read payload {hiqos, urgent, decerr, meta, id, laddr}, LSB first.
    localparam integer RP_LADDR = 0;
    localparam integer RP_ID = RP_LADDR + LADDR_W;
    localparam integer RP_META = RP_ID + AXI_ID_W;
    localparam integer RP_DECERR = RP_META + META_W;
    localparam integer RP_URGENT = RP_DECERR + 1;
    localparam integer RP_HIQOS = RP_URGENT + 1;
    localparam integer RP_W = RP_HIQOS + 1;

    // Write payload {hiqos, rmw, strb, data, laddr}, LSB first.
    localparam integer WP_LADDR = 0;
    localparam integer WP_DATA = WP_LADDR + LADDR_W;
    localparam integer WP_STRB = WP_DATA + LINE_W;
    localparam integer WP_RMW = WP_STRB + LINE_BYTES;
    localparam integer WP_HIQOS = WP_RMW + 1;
    localparam integer WP_W = WP_HIQOS + 1;

    initial begin
        if (NREQ < 2 || NREQ > 16) begin
            $error("fl_arb: NREQ must be 2..16 (%m)");
            $finish;
        end
        if (LINE_W != 8 * LINE_BYTES) begin
            $error("fl_arb: LINE_W must be 8 * LINE_BYTES (%m)");
            $finish;
        end
        if (LADDR_W < 1 || AXI_ID_W < 1 || META_W < 1 || ROB_W < 1) begin
            $error("fl_arb: LADDR_W, AXI_ID_W, META_W and ROB_W must be at least 1 (%m)");
            $finish;
        end
        if (PW_W < 1 || PW_W > 8) begin
            $error("fl_arb: PW_W must be 1..8 (%m)");
            $finish;
        end
    end

    // ------------------------------------------------------------------ read arbiter
    wire [NREQ-1:0]  rd_gnt;
    wire             rd_gnt_valid;
    wire [REQ_W-1:0] rd_gnt_idx;
    // Without a read-queue credit only DECERR reads are offered; the others wait.
    wire [NREQ-1:0]  rd_offer = rd_req_valid & (rd_req_decerr | {NREQ{rdq_credit}});
    wire [NREQ-1:0]  rd_wait = rd_req_wait | (rd_req_valid & ~rd_offer);
    wire             rd_grant_en = rob_alloc_valid;
    wire             rd_grant = rd_gnt_valid && rd_grant_en;

    fl_arb_pick #(
        .N            (NREQ),
        .PW_W         (PW_W)
    ) u_rd_pick (
        .clk          (clk),
        .rst          (rst),
        .cfg_weight   (cfg_arb_weight),
        .cfg_qos_en   (cfg_arb_qos_en),
        .cfg_age_limit(cfg_arb_age_limit),
        .req          (rd_offer),
        .req_urgent   (rd_req_urgent),
        .req_qos      (rd_req_qos),
        .req_wait     (rd_wait),
        .grant_en     (rd_grant_en),
        .gnt          (rd_gnt),
        .gnt_valid    (rd_gnt_valid),
        .gnt_idx      (rd_gnt_idx)
    );

    assign rd_req_ready = rd_gnt & {NREQ{rd_grant_en}};
    assign rob_alloc    = rd_grant;

    // ------------------------------------------------------------------ write arbiter
    wire [NREQ-1:0]  wr_gnt;
    wire             wr_gnt_valid;
    wire [REQ_W-1:0] wr_gnt_idx;
    wire             wr_grant = wr_gnt_valid && wb_credit;

    // Writes have no urgent class.
    fl_arb_pick #(
        .N            (NREQ),
        .PW_W         (PW_W)
    ) u_wr_pick (
        .clk          (clk),
        .rst          (rst),
        .cfg_weight   (cfg_arb_weight),
        .cfg_qos_en   (cfg_arb_qos_en),
        .cfg_age_limit(cfg_arb_age_limit),
        .req          (wr_req_valid),
        .req_urgent   ({NREQ{1'b0}}),
        .req_qos      (wr_req_qos),
        .req_wait     (wr_req_wait),
        .grant_en     (wb_credit),
        .gnt          (wr_gnt),
        .gnt_valid    (wr_gnt_valid),
        .gnt_idx      (wr_gnt_idx)
    );

    assign wr_req_ready = wr_gnt & {NREQ{wb_credit}};

    // ------------------------------------------------------------------ high-QoS flags
    // A piece is high QoS for the scheduler when cfg_sched_qos_en and its AxQOS is at least
    // cfg_sched_qos_level (a 4-bit compare per requester, before the payload mux).
    wire [NREQ-1:0] rd_hiqos;
    wire [NREQ-1:0] wr_hiqos;
    genvar q;
    generate
        for (q = 0; q < NREQ; q = q + 1) begin : g_hiqos
            assign rd_hiqos[q] = cfg_sched_qos_en && (rd_req_qos[q*4+:4] >= cfg_sched_qos_level);
            assign wr_hiqos[q] = cfg_sched_qos_en && (wr_req_qos[q*4+:4] >= cfg_sched_qos_level);
        end
    endgenerate

    // ------------------------------------------------------------------ payload muxes
    reg [RP_W-1:0] rd_pay_sel;
    reg [WP_W-1:0] wr_pay_sel;

    always @* begin : p_rd_pay_mux
        integer k;
        rd_pay_sel = {RP_W{1'b0}};
        for (k = 0; k < NREQ; k = k + 1) begin
            rd_pay_sel = rd_pay_sel | ({RP_W{rd_gnt[k]}} & {rd_hiqos[k],
                                                             rd_req_urgent[k],
                                                             rd_req_decerr[k],
                                                             rd_req_meta[k*META_W+:META_W],
                                                             rd_req_id[k*AXI_ID_W+:AXI_ID_W],
                                                             rd_req_laddr[k*LADDR_W+:LADDR_W]});
        end
    end

    always @* begin : p_wr_pay_mux
        integer k;
        wr_pay_sel = {WP_W{1'b0}};
        for (k = 0; k < NREQ; k = k + 1) begin
            wr_pay_sel = wr_pay_sel | ({WP_W{wr_gnt[k]}} & {wr_hiqos[k],
                                                             wr_req_rmw[k],
                                                             wr_req_strb[k*LINE_BYTES+:LINE_BYTES],
                                                             wr_req_data[k*LINE_W+:LINE_W],
                                                             wr_req_laddr[k*LADDR_W+:LADDR_W]});
        end
    end

    // ------------------------------------------------------------------ grant registers
    reg              a_rd_valid_reg;
    reg [REQ_W-1:0]  a_rd_req_reg;
    reg [RP_W-1:0]   a_rd_pay_reg;
    reg [ROB_W-1:0]  a_rd_rob_idx_reg;
    reg              a_wr_valid_reg;
    reg [REQ_W-1:0]  a_wr_req_reg;
    reg [WP_W-1:0]   a_wr_pay_reg;

    always @(posedge clk) begin
        if (rst) begin
            a_rd_valid_reg <= 1'b0;
            a_wr_valid_reg <= 1'b0;
        end else begin
            a_rd_valid_reg <= rd_grant;
            a_wr_valid_reg <= wr_grant;
        end
    end

    always @(posedge clk) begin
        if (rd_grant) begin
            a_rd_req_reg     <= rd_gnt_idx;
            a_rd_pay_reg     <= rd_pay_sel;
            a_rd_rob_idx_reg <= rob_alloc_idx;
        end
    end

    always @(posedge clk) begin
        if (wr_grant) begin
            a_wr_req_reg <= wr_gnt_idx;
            a_wr_pay_reg <= wr_pay_sel;
        end
    end

    assign a_rd_valid   = a_rd_valid_reg;
    assign a_rd_req     = a_rd_req_reg;
    assign a_rd_laddr   = a_rd_pay_reg[RP_LADDR+:LADDR_W];
    assign a_rd_id      = a_rd_pay_reg[RP_ID+:AXI_ID_W];
    assign a_rd_meta    = a_rd_pay_reg[RP_META+:META_W];
    assign a_rd_decerr  = a_rd_pay_reg[RP_DECERR];
    assign a_rd_urgent  = a_rd_pay_reg[RP_URGENT];
    assign a_rd_hiqos   = a_rd_pay_reg[RP_HIQOS];
    assign a_rd_rob_idx = a_rd_rob_idx_reg;

    assign a_wr_valid   = a_wr_valid_reg;
    assign a_wr_req     = a_wr_req_reg;
    assign a_wr_laddr   = a_wr_pay_reg[WP_LADDR+:LADDR_W];
    assign a_wr_data    = a_wr_pay_reg[WP_DATA+:LINE_W];
    assign a_wr_strb    = a_wr_pay_reg[WP_STRB+:LINE_BYTES];
    assign a_wr_rmw     = a_wr_pay_reg[WP_RMW];
    assign a_wr_hiqos   = a_wr_pay_reg[WP_HIQOS];

endmodule
