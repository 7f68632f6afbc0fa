// fl_axi_port_rd: read half of the AXI4 port. AR words cross into the core clock through an
// asynchronous FIFO, are split into line pieces for the arbiter (fl_axi_port_rd_split); the
// ROB's lines become R beats (fl_axi_port_rd_beat) that cross back through a second FIFO.
// At most RD_OUT bursts are outstanding at the AXI interface (port-domain count from the AR
// handshake to the handshake of its RLAST beat): s_axi_arready is low at the limit, and while
// stop (synchronized port_stop) or hold (port reset) is high. No AR word is given to the split
// while cfg_ctrl_en is low or flush is high; in flush every AR word is dropped and R beats are
// taken from the line buffer but not written. An exclusive read (ARLOCK) is popped only with no
// burst open and is then the only one open (its beats answer EXOKAY when it is monitored). An
// urgent AR word of another ID may be popped while a non-urgent burst is being split; its
// pieces go ahead of that burst's remaining ones (per-ID order kept, see the split).
// The core domain counts the bursts open from the AR pop to the last R beat (idle, drained).
// Latency (core cycles): AR popped in cycle 0, first piece at rd_req_* in cycle 1; a line
// pushed by the ROB in cycle t has its first beat written into the R FIFO at the end of t+1.
// Crossing latencies are those of fl_fifo_async (SYNC_STAGES + 1 cycles of the reader).
// Handshakes: AXI4 AR and R in the port domain; rd_req_valid/ready (AXI rules) and the ROB's
// rsp_valid push / rsp_ready level in the core domain; rsp_line_done pulses when a line leaves
// the line buffer (last beat written into the R FIFO, or dropped in flush).
`include "fl_defs.vh"

module fl_axi_port_rd #(
    parameter integer AXI_DATA_W = 128,
    parameter integer AXI_ID_W   = 8,
    parameter integer AXI_ADDR_W = 40,
    parameter integer LINE_BYTES = 64,
    parameter integer RD_OUT     = 16
) (
    // ---------------------------------------------------------------- port clock domain
    input  wire                                     s_axi_aclk,
    input  wire                                     s_axi_rst,
    input  wire                                     s_fifo_rst,
    input  wire                                     stop,
    input  wire                                     hold,
    input  wire [                     AXI_ID_W-1:0] s_axi_arid,
    input  wire [                   AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                              7:0] s_axi_arlen,
    input  wire [                              2:0] s_axi_arsize,
    input  wire [                              1:0] s_axi_arburst,
    input  wire                                     s_axi_arlock,
    input  wire [                              3:0] s_axi_arqos,
    input  wire                                     s_axi_arurgent,
    input  wire                                     s_axi_arvalid,
    output wire                                     s_axi_arready,
    output wire [                     AXI_ID_W-1:0] s_axi_rid,
    output wire [                   AXI_DATA_W-1:0] s_axi_rdata,
    output wire [                              1:0] s_axi_rresp,
    output wire                                     s_axi_rlast,
    output wire                                     s_axi_rvalid,
    input  wire                                     s_axi_rready,
    // ---------------------------------------------------------------- core clock domain
    input  wire                                     clk,
    input  wire                                     rst,
    input  wire                                     state_rst,
    input  wire                                     flush,
    input  wire [AXI_ADDR_W-$clog2(LINE_BYTES)-1:0] cfg_map_limit,
    input  wire                                     cfg_port_urgent,
    input  wire                                     cfg_urgent_qos_en,
    input  wire [                              3:0] cfg_urgent_qos,
    input  wire                                     cfg_ctrl_en,
    // Read pieces to the arbiter
    output wire                                     rd_req_valid,
    input  wire                                     rd_req_ready,
    output wire [AXI_ADDR_W-$clog2(LINE_BYTES)-1:0] rd_req_laddr,
    output wire [                     AXI_ID_W-1:0] rd_req_id,
    output wire [                              3:0] rd_req_qos,
    output wire                                     rd_req_urgent,
    output wire [                   `FL_META_W-1:0] rd_req_meta,
    output wire                                     rd_req_decerr,
    // Lines from the ROB
    input  wire                                     rsp_valid,
    output wire                                     rsp_ready,
    input  wire [               LINE_BYTES*8-1:0] rsp_data,
    input  wire [                     AXI_ID_W-1:0] rsp_id,
    input  wire [                   `FL_META_W-1:0] rsp_meta,
    input  wire [                              7:0] rsp_uerr,
    input  wire                                     rsp_decerr,
    output wire                                     rsp_line_done,  // a line left the buffer
    // Exclusive monitor record
    output wire                                     excl_set_valid,
    output wire [                     AXI_ID_W-1:0] excl_set_id,
    output wire [AXI_ADDR_W-$clog2(LINE_BYTES)-1:0] excl_set_laddr,
    // Status
    output wire                                     rd_idle,
    output wire                                     rd_drained,
    output wire                                     s_rd_drained
);

    localparam integer AR_FIFO_DEPTH = 8;
    localparam integer R_FIFO_DEPTH = 8;
    // Line buffer of the beat builder: two lines are kept free for the ROB's release loop (it
    // picks a line in the cycle it sees rsp_ready and presents it one cycle later), one holds
    // the line being walked, and the fourth covers the ROB's round robin over the requesters:
    // with three lines the beats stay back to back only if the ROB picks the port within 2
    // cycles of rsp_ready (doc/units/axi_port.rst gives what three lines cost at camera-soc).
    localparam integer BUF_LINES = 4;
    localparam integer OUT_W = $clog2(RD_OUT + 1);
    localparam [OUT_W-1:0] OUT_MAX = RD_OUT[OUT_W-1:0];
    // Credit counts of the interface limit and of the open bursts; the interface limit needs
    // only its avail flag, the open-burst count only its full value.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [OUT_W-1:0] s_out_credits_unused;
    wire             out_avail_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [OUT_W-1:0] out_credits;

    // AR FIFO word: {lock, urgent, qos, burst, size, len, addr, id}.
    localparam integer AR_ID_OFF = 0;
    localparam integer AR_ADDR_OFF = AR_ID_OFF + AXI_ID_W;
    localparam integer AR_LEN_OFF = AR_ADDR_OFF + AXI_ADDR_W;
    localparam integer AR_SIZE_OFF = AR_LEN_OFF + 8;
    localparam integer AR_BURST_OFF = AR_SIZE_OFF + 3;
    localparam integer AR_QOS_OFF = AR_BURST_OFF + 2;
    localparam integer AR_URGENT_OFF = AR_QOS_OFF + 4;
    localparam integer AR_LOCK_OFF = AR_URGENT_OFF + 1;
    localparam integer AR_W = AR_LOCK_OFF + 1;
    localparam integer OFF_BITS = $clog2(LINE_BYTES);

    // R FIFO word: {last, resp, data, id}.
    localparam integer R_ID_OFF = 0;
    localparam integer R_DATA_OFF = R_ID_OFF + AXI_ID_W;
    localparam integer R_RESP_OFF = R_DATA_OFF + AXI_DATA_W;
    localparam integer R_LAST_OFF = R_RESP_OFF + 2;
    localparam integer R_W = R_LAST_OFF + 1;

    // ------------------------------------------------------------------ AR crossing
    wire [AR_W-1:0] ar_s_data;
    wire            ar_s_valid;
    wire            ar_s_ready;
    // Source-side empty and the two-free flag are not needed: idle is judged from the core side.
    wire            ar_s_empty_unused;
    wire            ar_s_two_free_unused;
    wire            ar_m_valid;
    wire            ar_m_ready;
    wire [AR_W-1:0] ar_m_data;

    assign ar_s_data[AR_ID_OFF+:AXI_ID_W]     = s_axi_arid;
    assign ar_s_data[AR_ADDR_OFF+:AXI_ADDR_W] = s_axi_araddr;
    assign ar_s_data[AR_LEN_OFF+:8]           = s_axi_arlen;
    assign ar_s_data[AR_SIZE_OFF+:3]          = s_axi_arsize;
    assign ar_s_data[AR_BURST_OFF+:2]         = s_axi_arburst;
    assign ar_s_data[AR_QOS_OFF+:4]           = s_axi_arqos;
    assign ar_s_data[AR_URGENT_OFF]           = s_axi_arurgent;
    assign ar_s_data[AR_LOCK_OFF]             = s_axi_arlock;

    // No new AR is accepted while the port is stopped or held or RD_OUT bursts are
    // outstanding. The FIFO is written only with its s_ready high (the push is the handshake),
    // so a stop never withdraws a word waiting at a full FIFO.
    wire s_out_full;

    assign s_axi_arready = ar_s_ready && !stop && !hold && !s_out_full;
    assign ar_s_valid    = s_axi_arvalid && s_axi_arready;

    fl_fifo_async #(
        .WIDTH      (AR_W),
        .DEPTH      (AR_FIFO_DEPTH),
        .SYNC_STAGES(2)
    ) u_ar_fifo (
        .s_clk      (s_axi_aclk),
        .s_rst      (s_fifo_rst),
        .s_valid    (ar_s_valid),
        .s_ready    (ar_s_ready),
        .s_data     (ar_s_data),
        .s_two_free (ar_s_two_free_unused),
        .s_empty    (ar_s_empty_unused),
        .m_clk      (clk),
        .m_rst      (rst),
        .m_valid    (ar_m_valid),
        .m_ready    (ar_m_ready),
        .m_data     (ar_m_data)
    );

    // ------------------------------------------------------------------ interface limit
    // Bursts outstanding at the AXI interface (port domain): an accepted AR adds one, the
    // handshake of an RLAST beat removes one. Counting here, not after the AR FIFO, bounds
    // what the master sees, the AR FIFO and the R FIFO included.
    wire             s_ar_take = s_axi_arvalid && s_axi_arready;
    wire             s_rlast_take = s_axi_rvalid && s_axi_rready && s_axi_rlast;
    wire             s_out_avail;

    // Credits: one per burst the interface may still accept.
    fl_credit #(
        .MAX(RD_OUT)
    ) u_s_out (
        .clk  (s_axi_aclk),
        .rst  (s_axi_rst),
        .take (s_ar_take),
        .give (s_rlast_take),
        .avail(s_out_avail),
        .count(s_out_credits_unused)
    );

    assign s_out_full = !s_out_avail;

    // ------------------------------------------------------------------ open bursts (core)
    // Bursts open in the core domain, for rd_idle; never more than the interface count.
    wire             ar_pop;
    wire             split_ar_ready;
    wire             burst_close;
    wire             ar_allow;
    wire             ar_lock = ar_m_data[AR_LOCK_OFF];
    wire             none_open = out_credits == OUT_MAX;
    wire             ar_single;
    reg              excl_open_reg;

    // An exclusive read waits until no burst is open and is then the only one open, so the
    // lines on the read return are its own while excl_open_reg is high.
    assign ar_allow       = cfg_ctrl_en && !flush && !excl_open_reg && (!ar_lock || none_open);
    assign ar_m_ready     = split_ar_ready || flush;
    assign ar_pop         = ar_m_valid && split_ar_ready;
    assign excl_set_valid = ar_pop && ar_lock && ar_single;
    assign excl_set_id    = ar_m_data[AR_ID_OFF+:AXI_ID_W];
    assign excl_set_laddr = ar_m_data[AR_ADDR_OFF+OFF_BITS+:AXI_ADDR_W-OFF_BITS];

    always @(posedge clk) begin
        if (state_rst) begin
            excl_open_reg <= 1'b0;
        end else if (excl_set_valid) begin
            excl_open_reg <= 1'b1;
        end else if (burst_close) begin
            excl_open_reg <= 1'b0;
        end
    end

    // Credits: one per burst not open in the core domain; all back means nothing is open.
    fl_credit #(
        .MAX(RD_OUT)
    ) u_out (
        .clk  (clk),
        .rst  (state_rst),
        .take (ar_pop),
        .give (burst_close),
        .avail(out_avail_unused),
        .count(out_credits)
    );

    // ------------------------------------------------------------------ burst split
    wire split_busy;

    fl_axi_port_rd_split #(
        .AXI_DATA_W       (AXI_DATA_W),
        .AXI_ID_W         (AXI_ID_W),
        .AXI_ADDR_W       (AXI_ADDR_W),
        .LINE_BYTES       (LINE_BYTES)
    ) u_split (
        .clk              (clk),
        .rst              (state_rst),
        .cfg_map_limit    (cfg_map_limit),
        .cfg_port_urgent  (cfg_port_urgent),
        .cfg_urgent_qos_en(cfg_urgent_qos_en),
        .cfg_urgent_qos   (cfg_urgent_qos),
        .ar_valid         (ar_m_valid),
        .ar_ready         (split_ar_ready),
        .ar_allow         (ar_allow),
        .ar_id            (ar_m_data[AR_ID_OFF+:AXI_ID_W]),
        .ar_addr          (ar_m_data[AR_ADDR_OFF+:AXI_ADDR_W]),
        .ar_len           (ar_m_data[AR_LEN_OFF+:8]),
        .ar_size          (ar_m_data[AR_SIZE_OFF+:3]),
        .ar_burst         (ar_m_data[AR_BURST_OFF+:2]),
        .ar_qos           (ar_m_data[AR_QOS_OFF+:4]),
        .ar_urgent        (ar_m_data[AR_URGENT_OFF]),
        .ar_lock          (ar_lock),
        .rd_req_valid     (rd_req_valid),
        .rd_req_ready     (rd_req_ready),
        .rd_req_laddr     (rd_req_laddr),
        .rd_req_id        (rd_req_id),
        .rd_req_qos       (rd_req_qos),
        .rd_req_urgent    (rd_req_urgent),
        .rd_req_meta      (rd_req_meta),
        .rd_req_decerr    (rd_req_decerr),
        .ar_single        (ar_single),
        .busy             (split_busy)
    );

    // ------------------------------------------------------------------ R beats
    wire                  r_valid;
    wire                  r_ready;
    wire [AXI_ID_W-1:0]   r_id;
    wire [AXI_DATA_W-1:0] r_data;
    wire [1:0]            r_resp;
    wire                  r_last;
    wire                  beat_empty;

    fl_axi_port_rd_beat #(
        .AXI_DATA_W(AXI_DATA_W),
        .AXI_ID_W  (AXI_ID_W),
        .LINE_BYTES(LINE_BYTES),
        .BUF_LINES (BUF_LINES)
    ) u_beat (
        .clk       (clk),
        .rst       (state_rst),
        .rsp_valid (rsp_valid),
        .rsp_ready (rsp_ready),
        .rsp_data  (rsp_data),
        .rsp_id    (rsp_id),
        .rsp_meta  (rsp_meta),
        .rsp_uerr  (rsp_uerr),
        .rsp_decerr(rsp_decerr),
        .exokay    (excl_open_reg),
        .r_valid   (r_valid),
        .r_ready   (r_ready),
        .r_id      (r_id),
        .r_data    (r_data),
        .r_resp    (r_resp),
        .r_last    (r_last),
        .line_done (rsp_line_done),
        .empty     (beat_empty)
    );

    assign burst_close = r_valid && r_ready && r_last;

    // In flush the beats are taken and dropped; otherwise a beat is written into the R FIFO
    // only with its s_ready high.
    wire r_s_valid;
    wire r_s_ready;

    assign r_ready   = r_s_ready || flush;
    assign r_s_valid = r_valid && r_s_ready && !flush;

    // ------------------------------------------------------------------ R crossing
    wire [R_W-1:0] r_s_data;
    wire           r_s_empty;
    // The beat path is paced by s_ready alone.
    wire           r_s_two_free_unused;
    wire           r_m_valid;
    wire           r_m_ready;
    wire [R_W-1:0] r_m_data;

    assign r_s_data[R_ID_OFF+:AXI_ID_W]     = r_id;
    assign r_s_data[R_DATA_OFF+:AXI_DATA_W] = r_data;
    assign r_s_data[R_RESP_OFF+:2]          = r_resp;
    assign r_s_data[R_LAST_OFF]             = r_last;

    fl_fifo_async #(
        .WIDTH      (R_W),
        .DEPTH      (R_FIFO_DEPTH),
        .SYNC_STAGES(2)
    ) u_r_fifo (
        .s_clk      (clk),
        .s_rst      (rst),
        .s_valid    (r_s_valid),
        .s_ready    (r_s_ready),
        .s_data     (r_s_data),
        .s_two_free (r_s_two_free_unused),
        .s_empty    (r_s_empty),
        .m_clk      (s_axi_aclk),
        .m_rst      (s_fifo_rst),
        .m_valid    (r_m_valid),
        .m_ready    (r_m_ready),
        .m_data     (r_m_data)
    );

    // While held, every R beat is popped and dropped; RVALID is the FIFO's registered-pointer
    // compare and-ed with the registered hold.
    assign s_axi_rvalid = r_m_valid && !hold;
    assign r_m_ready    = s_axi_rready || hold;

    // RID, RRESP and RLAST are 0 while RVALID is low: the FIFO storage is not reset, and a
    // control output must be known from the end of reset on (the gate-level check starts from
    // X). RDATA is data and is not masked (don't-care while RVALID is low). The mask is one AND
    // level after the storage read mux, on the same cycle (no added latency).
    assign s_axi_rid   = {AXI_ID_W{s_axi_rvalid}} & r_m_data[R_ID_OFF+:AXI_ID_W];
    assign s_axi_rdata = r_m_data[R_DATA_OFF+:AXI_DATA_W];
    assign s_axi_rresp = {2{s_axi_rvalid}} & r_m_data[R_RESP_OFF+:2];
    assign s_axi_rlast = s_axi_rvalid & r_m_data[R_LAST_OFF];

    // ------------------------------------------------------------------ status
    assign rd_idle = none_open && !ar_m_valid && r_s_empty && !split_busy && beat_empty;
    // Drained for a port reset: every read in flight answered by the ROB, nothing to split.
    assign rd_drained = none_open && !ar_m_valid && !split_busy && beat_empty;
    assign s_rd_drained = !r_m_valid;

endmodule
