// fl_axi_port: AXI4 slave port front end, one per port. Thin wrapper over the read half
// (fl_axi_port_rd) and the write half (fl_axi_port_wr): AW, W and AR cross into the core clock
// and B and R cross back through fl_fifo_async; bursts are split into line pieces for the
// arbiter, read lines from the ROB become R beats, W beats are assembled into lines.
// Besides the FIFOs, port_stop crosses (fl_sync_bit): it holds AWREADY and ARREADY low; W, R
// and B keep flowing. The port reset crosses through fl_axi_port_rst: the port holds, the core
// side drains the port's work and drops its responses, then both run again (FIFOs drained, not
// reset). An exclusive monitor (fl_axi_port_excl) answers AxLOCK accesses. s_axi_req_pend
// (port-domain register): ARVALID or AWVALID, or the reset hold, while stopped.
// Latency (core cycles): AR popped in cycle 0, first piece at rd_req_* in cycle 1; ROB push
// in cycle t, first R beat into the R FIFO at the end of t+1; one W beat per cycle, a line
// offered the cycle after its last beat. port_idle is registered, gated by port_stop.
// Handshakes: AXI4 in the port domain; rd_req/wr_req valid/ready (AXI rules), the ROB's
// rsp_valid push with the rsp_ready level (high while two lines are free) in the core domain;
// rsp_line_done pulses when a line leaves the line buffer (for the arbiter's ROB line caps).
// Not used: AxCACHE, AxPROT, WLAST (a burst ends after AxLEN + 1 beats).
`include "fl_defs.vh"

module fl_axi_port #(
    parameter integer AXI_DATA_W = 128,
    parameter integer AXI_ID_W   = 8,
    parameter integer AXI_ADDR_W = 40,
    parameter integer LINE_BYTES = 64,
    parameter integer RD_OUT     = 16,
    parameter integer WR_OUT     = 16
) (
    // ---------------------------------------------------------------- port clock domain
    input  wire                                     s_axi_aclk,
    input  wire                                     s_axi_rst,
    input  wire                                     s_axi_core_rst,
    // AXI4 write address
    input  wire [                     AXI_ID_W-1:0] s_axi_awid,
    input  wire [                   AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                              7:0] s_axi_awlen,
    input  wire [                              2:0] s_axi_awsize,
    input  wire [                              1:0] s_axi_awburst,
    input  wire                                     s_axi_awlock,
    /* verilator lint_off UNUSEDSIGNAL */
    // Cache and protection attributes are not used.
    input  wire [                              3:0] s_axi_awcache,
    input  wire [                              2:0] s_axi_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                              3:0] s_axi_awqos,
    input  wire                                     s_axi_awvalid,
    output wire                                     s_axi_awready,
    // AXI4 write data
    input  wire [                   AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [                 AXI_DATA_W/8-1:0] s_axi_wstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // A burst ends after AWLEN + 1 beats; WLAST is not used.
    input  wire                                     s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                     s_axi_wvalid,
    output wire                                     s_axi_wready,
    // AXI4 write response
    output wire [                     AXI_ID_W-1:0] s_axi_bid,
    output wire [                              1:0] s_axi_bresp,
    output wire                                     s_axi_bvalid,
    input  wire                                     s_axi_bready,
    // AXI4 read address (s_axi_arurgent: display read sideband, per AR)
    input  wire [                     AXI_ID_W-1:0] s_axi_arid,
    input  wire [                   AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                              7:0] s_axi_arlen,
    input  wire [                              2:0] s_axi_arsize,
    input  wire [                              1:0] s_axi_arburst,
    input  wire                                     s_axi_arlock,
    /* verilator lint_off UNUSEDSIGNAL */
    // Cache and protection attributes are not used.
    input  wire [                              3:0] s_axi_arcache,
    input  wire [                              2:0] s_axi_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                              3:0] s_axi_arqos,
    input  wire                                     s_axi_arurgent,
    input  wire                                     s_axi_arvalid,
    output wire                                     s_axi_arready,
    // AXI4 read data
    output wire [                     AXI_ID_W-1:0] s_axi_rid,
    output wire [                   AXI_DATA_W-1:0] s_axi_rdata,
    output wire [                              1:0] s_axi_rresp,
    output wire                                     s_axi_rlast,
    output wire                                     s_axi_rvalid,
    input  wire                                     s_axi_rready,
    // ---------------------------------------------------------------- core clock domain
    input  wire                                     clk,
    input  wire                                     rst,
    // Configuration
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
    // Write pieces to the arbiter
    output wire                                     wr_req_valid,
    input  wire                                     wr_req_ready,
    output wire [AXI_ADDR_W-$clog2(LINE_BYTES)-1:0] wr_req_laddr,
    output wire [                              3:0] wr_req_qos,
    output wire [               LINE_BYTES*8-1:0] wr_req_data,
    output wire [                 LINE_BYTES-1:0] wr_req_strb,
    output wire                                     wr_req_rmw,
    // Read lines from the ROB (payload shared by all requesters)
    input  wire                                     rsp_valid,
    output wire                                     rsp_ready,
    input  wire [               LINE_BYTES*8-1:0] rsp_data,
    input  wire [                     AXI_ID_W-1:0] rsp_id,
    input  wire [                   `FL_META_W-1:0] rsp_meta,
    input  wire [                              7:0] rsp_uerr,
    input  wire                                     rsp_decerr,
    output wire                                     rsp_line_done,  // a line left the port
    // Power manager
    input  wire                                     port_stop,
    output wire                                     port_idle,
    // ---------------------------------------------------------------- port clock domain
    output wire                                     s_axi_req_pend
);

    localparam integer BUS_BYTES = AXI_DATA_W / 8;
    localparam integer LADDR_W = AXI_ADDR_W - $clog2(LINE_BYTES);
    // Exclusive monitor entries (IDs with an exclusive read monitored at a time).
    localparam integer EXCL_ENTRIES = 4;
    localparam integer DATA_W_P2 = 1 << $clog2(AXI_DATA_W);
    localparam integer LINE_BYTES_P2 = 1 << $clog2(LINE_BYTES);

    // ------------------------------------------------------------------ parameter checks
    initial begin
        if ((AXI_DATA_W < 32) || (AXI_DATA_W > 8 * LINE_BYTES) || (DATA_W_P2 != AXI_DATA_W)) begin
            $error("fl_axi_port: AXI_DATA_W must be a power of two, 32..8*LINE_BYTES (%m)");
            $finish;
        end
        if ((LINE_BYTES < 8) || (LINE_BYTES > 64) || (LINE_BYTES_P2 != LINE_BYTES)) begin
            $error("fl_axi_port: LINE_BYTES must be a power of two, 8..64 (%m)");
            $finish;
        end
        if ((RD_OUT < 1) || (RD_OUT > 64) || (WR_OUT < 1) || (WR_OUT > 64)) begin
            $error("fl_axi_port: RD_OUT and WR_OUT must be 1..64 (%m)");
            $finish;
        end
        if ((AXI_ID_W < 1) || (AXI_ADDR_W < $clog2(LINE_BYTES) + 12)) begin
            $error("fl_axi_port: AXI_ID_W must be >= 1, AXI_ADDR_W >= 12 + log2(LINE_BYTES) (%m)");
            $finish;
        end
        if (BUS_BYTES * 8 != AXI_DATA_W) begin
            $error("fl_axi_port: AXI_DATA_W must be a whole number of bytes (%m)");
            $finish;
        end
    end

    // ------------------------------------------------------------------ port reset
    // The port domain's own state is reset by the port reset or the core reset; both start a
    // hold through the handshake. The FIFOs' port side is reset by the core reset only.
    wire s_rst = s_axi_rst || s_axi_core_rst;
    wire hold;
    wire s_rd_drained;
    wire s_wr_drained;
    wire flush;
    wire flush_ack;
    wire rd_drained;
    wire wr_drained;
    // Core-side state of the port: reset by the core reset and while the drain is acknowledged.
    wire state_rst = rst || flush_ack;

    fl_axi_port_rst #(
        .SYNC_STAGES(2)
    ) u_rst (
        .a_clk    (s_axi_aclk),
        .a_rst    (s_rst),
        .a_drained(s_rd_drained && s_wr_drained),
        .a_hold   (hold),
        .b_clk    (clk),
        .b_rst    (rst),
        .b_drained(rd_drained && wr_drained),
        .b_flush  (flush),
        .b_ack    (flush_ack)
    );

    // ------------------------------------------------------------------ stop (port domain)
    // The stop synchronizer is reset by the core reset only: port_stop is a core-domain level
    // that a port reset does not change, and a stopped port in its reset hold must keep its
    // wake request (s_axi_req_pend) up through ARESETn low, not drop it until the hold.
    wire stop;
    reg  req_pend_reg;

    fl_sync_bit #(
        .WIDTH (1),
        .STAGES(2)
    ) u_stop_sync (
        .clk   (s_axi_aclk),
        .rst   (s_axi_core_rst),
        .d     (port_stop),
        .q     (stop)
    );

    // A stopped port may have its core clock gated: a request or the reset hold asks for it.
    always @(posedge s_axi_aclk) begin
        if (s_axi_core_rst) begin
            req_pend_reg <= 1'b0;
        end else begin
            req_pend_reg <= stop && (s_axi_arvalid || s_axi_awvalid || hold);
        end
    end

    // ------------------------------------------------------------------ exclusive monitor
    wire                excl_set_valid;
    wire [AXI_ID_W-1:0] excl_set_id;
    wire [LADDR_W-1:0]  excl_set_laddr;
    wire                excl_clr_valid;
    wire [LADDR_W-1:0]  excl_clr_laddr;
    wire [AXI_ID_W-1:0] excl_chk_id;
    wire [LADDR_W-1:0]  excl_chk_laddr;
    wire                excl_match;

    fl_axi_port_excl #(
        .AXI_ID_W (AXI_ID_W),
        .LADDR_W  (LADDR_W),
        .ENTRIES  (EXCL_ENTRIES)
    ) u_excl (
        .clk      (clk),
        .rst      (state_rst),
        .set_valid(excl_set_valid),
        .set_id   (excl_set_id),
        .set_laddr(excl_set_laddr),
        .clr_valid(excl_clr_valid),
        .clr_laddr(excl_clr_laddr),
        .chk_id   (excl_chk_id),
        .chk_laddr(excl_chk_laddr),
        .chk_match(excl_match)
    );

    assign s_axi_req_pend = req_pend_reg;

    // ------------------------------------------------------------------ read half
    wire rd_idle;

    fl_axi_port_rd #(
        .AXI_DATA_W       (AXI_DATA_W),
        .AXI_ID_W         (AXI_ID_W),
        .AXI_ADDR_W       (AXI_ADDR_W),
        .LINE_BYTES       (LINE_BYTES),
        .RD_OUT           (RD_OUT)
    ) u_rd (
        .s_axi_aclk       (s_axi_aclk),
        .s_axi_rst        (s_rst),
        .s_fifo_rst       (s_axi_core_rst),
        .stop             (stop),
        .hold             (hold),
        .s_axi_arid       (s_axi_arid),
        .s_axi_araddr     (s_axi_araddr),
        .s_axi_arlen      (s_axi_arlen),
        .s_axi_arsize     (s_axi_arsize),
        .s_axi_arburst    (s_axi_arburst),
        .s_axi_arlock     (s_axi_arlock),
        .s_axi_arqos      (s_axi_arqos),
        .s_axi_arurgent   (s_axi_arurgent),
        .s_axi_arvalid    (s_axi_arvalid),
        .s_axi_arready    (s_axi_arready),
        .s_axi_rid        (s_axi_rid),
        .s_axi_rdata      (s_axi_rdata),
        .s_axi_rresp      (s_axi_rresp),
        .s_axi_rlast      (s_axi_rlast),
        .s_axi_rvalid     (s_axi_rvalid),
        .s_axi_rready     (s_axi_rready),
        .clk              (clk),
        .rst              (rst),
        .state_rst        (state_rst),
        .flush            (flush),
        .cfg_map_limit    (cfg_map_limit),
        .cfg_port_urgent  (cfg_port_urgent),
        .cfg_urgent_qos_en(cfg_urgent_qos_en),
        .cfg_urgent_qos   (cfg_urgent_qos),
        .cfg_ctrl_en      (cfg_ctrl_en),
        .rd_req_valid     (rd_req_valid),
        .rd_req_ready     (rd_req_ready),
        .rd_req_laddr     (rd_req_laddr),
        .rd_req_id        (rd_req_id),
        .rd_req_qos       (rd_req_qos),
        .rd_req_urgent    (rd_req_urgent),
        .rd_req_meta      (rd_req_meta),
        .rd_req_decerr    (rd_req_decerr),
        .rsp_valid        (rsp_valid),
        .rsp_ready        (rsp_ready),
        .rsp_data         (rsp_data),
        .rsp_id           (rsp_id),
        .rsp_meta         (rsp_meta),
        .rsp_uerr         (rsp_uerr),
        .rsp_decerr       (rsp_decerr),
        .rsp_line_done    (rsp_line_done),
        .excl_set_valid   (excl_set_valid),
        .excl_set_id      (excl_set_id),
        .excl_set_laddr   (excl_set_laddr),
        .rd_idle          (rd_idle),
        .rd_drained       (rd_drained),
        .s_rd_drained     (s_rd_drained)
    );

    // ------------------------------------------------------------------ write half
    wire wr_idle;

    fl_axi_port_wr #(
        .AXI_DATA_W   (AXI_DATA_W),
        .AXI_ID_W     (AXI_ID_W),
        .AXI_ADDR_W   (AXI_ADDR_W),
        .LINE_BYTES   (LINE_BYTES),
        .WR_OUT       (WR_OUT)
    ) u_wr (
        .s_axi_aclk   (s_axi_aclk),
        .s_axi_rst    (s_rst),
        .s_fifo_rst   (s_axi_core_rst),
        .stop         (stop),
        .hold         (hold),
        .s_axi_awid   (s_axi_awid),
        .s_axi_awaddr (s_axi_awaddr),
        .s_axi_awlen  (s_axi_awlen),
        .s_axi_awsize (s_axi_awsize),
        .s_axi_awburst(s_axi_awburst),
        .s_axi_awlock (s_axi_awlock),
        .s_axi_awqos  (s_axi_awqos),
        .s_axi_awvalid(s_axi_awvalid),
        .s_axi_awready(s_axi_awready),
        .s_axi_wdata  (s_axi_wdata),
        .s_axi_wstrb  (s_axi_wstrb),
        .s_axi_wvalid (s_axi_wvalid),
        .s_axi_wready (s_axi_wready),
        .s_axi_bid    (s_axi_bid),
        .s_axi_bresp  (s_axi_bresp),
        .s_axi_bvalid (s_axi_bvalid),
        .s_axi_bready (s_axi_bready),
        .clk          (clk),
        .rst          (rst),
        .state_rst    (state_rst),
        .flush        (flush),
        .cfg_map_limit(cfg_map_limit),
        .cfg_ctrl_en  (cfg_ctrl_en),
        .wr_req_valid (wr_req_valid),
        .wr_req_ready (wr_req_ready),
        .wr_req_laddr (wr_req_laddr),
        .wr_req_qos   (wr_req_qos),
        .wr_req_data  (wr_req_data),
        .wr_req_strb  (wr_req_strb),
        .excl_chk_id  (excl_chk_id),
        .excl_chk_laddr(excl_chk_laddr),
        .excl_match   (excl_match),
        .excl_clr_valid(excl_clr_valid),
        .excl_clr_laddr(excl_clr_laddr),
        .wr_idle      (wr_idle),
        .wr_drained   (wr_drained),
        .s_wr_drained (s_wr_drained)
    );

    // Ports never force a read-modify-write; the write buffer decides from the strobes.
    assign wr_req_rmw = 1'b0;

    // ------------------------------------------------------------------ idle (core domain)
    // idle_reg: nothing open or queued in either half (registered). While port_stop is high,
    // idle is reported only once the port domain has acknowledged the stop, so an AR or AW
    // accepted just before the stop took effect is visible at the FIFO's core side first.
    // The acknowledge has one more synchronizer stage than the FIFO pointers, and it is
    // registered once more (stop_seen_reg), so idle_reg has already sampled the pointer of the
    // last accepted word when it is trusted. port_stop gates the output directly: in the first
    // cycle of a stop, a registered idle from the cycle before would be stale. After port_stop
    // falls, a new stop is trusted only once the old acknowledge has fallen (stop_armed_reg),
    // so a short low pulse of port_stop cannot reuse a stale acknowledge; a pulse shorter than
    // the acknowledge's round trip has its fall seen under the new stop, and arms it then.
    // After a core reset the port domain is held (its reset hold, s_rst) until the reset
    // handshake that follows has ended: it has accepted nothing. So from the reset until the
    // flush of that handshake falls (the hold falls only after it) the port is idle, and
    // stopped if port_stop was high in reset (a Q-channel quiescent from reset), although the
    // stop acknowledge has not come back yet; rst_quiet_reg marks that span.
    wire stop_ack;
    reg  stop_armed_reg;
    reg  stop_armed_next;
    reg  stop_seen_reg;
    reg  idle_reg;
    reg  rst_quiet_reg;
    reg  rst_flush_reg;

    fl_sync_bit #(
        .WIDTH (1),
        .STAGES(3)
    ) u_stop_ack_sync (
        .clk   (clk),
        .rst   (rst),
        .d     (stop),
        .q     (stop_ack)
    );

    always @* begin
        stop_armed_next = stop_armed_reg;
        if (!port_stop) begin
            stop_armed_next = !stop_ack;
        end else if (!stop_ack) begin
            stop_armed_next = 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            stop_armed_reg <= 1'b1;
            stop_seen_reg  <= 1'b0;
            idle_reg       <= 1'b1;
            rst_quiet_reg  <= 1'b1;
            rst_flush_reg  <= 1'b0;
        end else begin
            stop_armed_reg <= stop_armed_next;
            stop_seen_reg  <= port_stop && stop_ack && stop_armed_reg;
            idle_reg       <= rd_idle && wr_idle && (!flush || rst_quiet_reg);
            rst_quiet_reg  <= rst_quiet_reg && (flush || !rst_flush_reg);
            rst_flush_reg  <= rst_flush_reg || flush;
        end
    end

    assign port_idle = idle_reg && (!port_stop || stop_seen_reg || rst_quiet_reg);

endmodule
