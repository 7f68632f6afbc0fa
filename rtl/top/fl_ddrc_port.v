// fl_ddrc_port: one AXI4 port of fl_ddrc with its clock and reset cells: the port reset
// synchronizer and the core reset on the port clock, the clock gate of the port's core side,
// the AXI4 port front end (fl_axi_port), the BVALID/RVALID reset mask, and the core-clock
// synchronizers of the port's wake request and of its Q-channel request.
// Latency: that of fl_axi_port (doc/units/axi_port.rst); the wake and QREQn synchronizers add
// two core cycles each.
// Handshakes: AXI4 valid/ready per channel on s_axi_aclk; rd_req/wr_req valid/ready and the
// shared-payload response rsp_valid/rsp_ready on the gated core clock (port_core_clk).
// Clocks: s_axi_aclk (port), core_clk (free running; the port's core side runs on the gated
// port_core_clk, enabled by the power manager's port_clk_en).
`include "fl_defs.vh"

module fl_ddrc_port #(
    parameter integer AXI_DATA_W = 128,
    parameter integer AXI_ID_W   = 8,
    parameter integer AXI_ADDR_W = 40,
    parameter integer LINE_BYTES = 64,
    parameter integer RD_OUT     = 16,
    parameter integer WR_OUT     = 16
) (
    // ---------------------------------------------------------------- AXI4 slave, port clock
    input  wire                          s_axi_aclk,
    input  wire                          s_axi_aresetn,   // port reset, active low
    input  wire [AXI_ID_W-1:0]           s_axi_awid,
    input  wire [AXI_ADDR_W-1:0]         s_axi_awaddr,
    input  wire [7:0]                    s_axi_awlen,
    input  wire [2:0]                    s_axi_awsize,
    input  wire [1:0]                    s_axi_awburst,
    input  wire                          s_axi_awlock,
    input  wire [3:0]                    s_axi_awcache,
    input  wire [2:0]                    s_axi_awprot,
    input  wire [3:0]                    s_axi_awqos,
    input  wire                          s_axi_awvalid,
    output wire                          s_axi_awready,
    input  wire [AXI_DATA_W-1:0]         s_axi_wdata,
    input  wire [AXI_DATA_W/8-1:0]       s_axi_wstrb,
    input  wire                          s_axi_wlast,
    input  wire                          s_axi_wvalid,
    output wire                          s_axi_wready,
    output wire [AXI_ID_W-1:0]           s_axi_bid,
    output wire [1:0]                    s_axi_bresp,
    output wire                          s_axi_bvalid,
    input  wire                          s_axi_bready,
    input  wire [AXI_ID_W-1:0]           s_axi_arid,
    input  wire [AXI_ADDR_W-1:0]         s_axi_araddr,
    input  wire [7:0]                    s_axi_arlen,
    input  wire [2:0]                    s_axi_arsize,
    input  wire [1:0]                    s_axi_arburst,
    input  wire                          s_axi_arlock,
    input  wire [3:0]                    s_axi_arcache,
    input  wire [2:0]                    s_axi_arprot,
    input  wire [3:0]                    s_axi_arqos,
    input  wire                          s_axi_arurgent,  // display read sideband, per AR
    input  wire                          s_axi_arvalid,
    output wire                          s_axi_arready,
    output wire [AXI_ID_W-1:0]           s_axi_rid,
    output wire [AXI_DATA_W-1:0]         s_axi_rdata,
    output wire [1:0]                    s_axi_rresp,
    output wire                          s_axi_rlast,
    output wire                          s_axi_rvalid,
    input  wire                          s_axi_rready,
    // ---------------------------------------------------------------- Q-channel request
    input  wire                          s_qreq_n,        // asynchronous
    output wire                          s_qreq_n_sync,   // on core_clk
    // ---------------------------------------------------------------- core clock and reset
    input  wire                          core_clk,
    input  wire                          core_rst_n,      // pin, for the port-clock copy
    input  wire                          rst,             // core reset, synchronized
    input  wire                          test_en,         // forces the clock gate on
    // ---------------------------------------------------------------- configuration
    input  wire [AXI_ADDR_W-$clog2(LINE_BYTES)-1:0] cfg_map_limit,
    input  wire                          cfg_port_urgent,
    input  wire                          cfg_urgent_qos_en,
    input  wire [3:0]                    cfg_urgent_qos,
    input  wire                          cfg_ctrl_en,     // requests accepted
    // ---------------------------------------------------------------- power manager
    input  wire                          port_clk_en,
    input  wire                          port_stop,
    output wire                          port_idle,
    output wire                          port_wake,       // on core_clk
    // ---------------------------------------------------------------- read pieces
    output wire                          rd_req_valid,
    input  wire                          rd_req_ready,
    output wire [AXI_ADDR_W-$clog2(LINE_BYTES)-1:0] rd_req_laddr,
    output wire [AXI_ID_W-1:0]           rd_req_id,
    output wire [3:0]                    rd_req_qos,
    output wire                          rd_req_urgent,
    output wire [`FL_META_W-1:0]         rd_req_meta,
    output wire                          rd_req_decerr,
    // ---------------------------------------------------------------- write lines
    output wire                          wr_req_valid,
    input  wire                          wr_req_ready,
    output wire [AXI_ADDR_W-$clog2(LINE_BYTES)-1:0] wr_req_laddr,
    output wire [3:0]                    wr_req_qos,
    output wire [8*LINE_BYTES-1:0]       wr_req_data,
    output wire [LINE_BYTES-1:0]         wr_req_strb,
    output wire                          wr_req_rmw,
    // ---------------------------------------------------------------- ROB responses
    input  wire                          rsp_valid,
    output wire                          rsp_ready,
    input  wire [8*LINE_BYTES-1:0]       rsp_data,        // shared payload
    input  wire [AXI_ID_W-1:0]           rsp_id,
    input  wire [`FL_META_W-1:0]         rsp_meta,
    input  wire [7:0]                    rsp_uerr,        // per 64-bit word
    input  wire                          rsp_decerr,
    output wire                          rsp_line_done
);

    // ------------------------------------------------------------------ parameter checks
    initial begin
        if (LINE_BYTES != 32 && LINE_BYTES != 64) begin
            $error("fl_ddrc_port: LINE_BYTES must be 32 or 64 (%m)");
            $finish;
        end
        if (AXI_DATA_W > 8 * LINE_BYTES || AXI_DATA_W < 32) begin
            $error("fl_ddrc_port: AXI_DATA_W must be 32..8*LINE_BYTES bits (%m)");
            $finish;
        end
    end

    wire port_rst;
    wire port_core_rst;
    wire port_core_clk;
    wire port_bvalid;     // BVALID/RVALID before the reset mask
    wire port_rvalid;
    wire s_axi_req_pend;

    fl_rst_sync #(
        .STAGES(2)
    ) u_port_rst_sync (
        .clk      (s_axi_aclk),
        .rst_in_n (s_axi_aresetn),
        .rst      (port_rst)
    );

    // The core reset on the port clock: it resets the port side of the port's FIFOs
    // (the port reset alone only holds and drains them).
    fl_rst_sync #(
        .STAGES(2)
    ) u_port_core_rst_sync (
        .clk      (s_axi_aclk),
        .rst_in_n (core_rst_n),
        .rst      (port_core_rst)
    );

    fl_clk_gate u_port_cg (
        .clk_in  (core_clk),
        .en      (port_clk_en),
        .test_en (test_en),
        .clk_out (port_core_clk)
    );

    fl_axi_port #(
        .AXI_DATA_W    (AXI_DATA_W),
        .AXI_ID_W      (AXI_ID_W),
        .AXI_ADDR_W    (AXI_ADDR_W),
        .LINE_BYTES    (LINE_BYTES),
        .RD_OUT        (RD_OUT),
        .WR_OUT        (WR_OUT)
    ) u_axi_port (
        // port clock domain
        .s_axi_aclk    (s_axi_aclk),
        .s_axi_rst     (port_rst),
        .s_axi_core_rst(port_core_rst),
        .s_axi_awid    (s_axi_awid),
        .s_axi_awaddr  (s_axi_awaddr),
        .s_axi_awlen   (s_axi_awlen),
        .s_axi_awsize  (s_axi_awsize),
        .s_axi_awburst (s_axi_awburst),
        .s_axi_awlock  (s_axi_awlock),
        .s_axi_awcache (s_axi_awcache),
        .s_axi_awprot  (s_axi_awprot),
        .s_axi_awqos   (s_axi_awqos),
        .s_axi_awvalid (s_axi_awvalid),
        .s_axi_awready (s_axi_awready),
        .s_axi_wdata   (s_axi_wdata),
        .s_axi_wstrb   (s_axi_wstrb),
        .s_axi_wlast   (s_axi_wlast),
        .s_axi_wvalid  (s_axi_wvalid),
        .s_axi_wready  (s_axi_wready),
        .s_axi_bid     (s_axi_bid),
        .s_axi_bresp   (s_axi_bresp),
        .s_axi_bvalid  (port_bvalid),
        .s_axi_bready  (s_axi_bready),
        .s_axi_arid    (s_axi_arid),
        .s_axi_araddr  (s_axi_araddr),
        .s_axi_arlen   (s_axi_arlen),
        .s_axi_arsize  (s_axi_arsize),
        .s_axi_arburst (s_axi_arburst),
        .s_axi_arlock  (s_axi_arlock),
        .s_axi_arcache (s_axi_arcache),
        .s_axi_arprot  (s_axi_arprot),
        .s_axi_arqos   (s_axi_arqos),
        .s_axi_arurgent(s_axi_arurgent),
        .s_axi_arvalid (s_axi_arvalid),
        .s_axi_arready (s_axi_arready),
        .s_axi_rid     (s_axi_rid),
        .s_axi_rdata   (s_axi_rdata),
        .s_axi_rresp   (s_axi_rresp),
        .s_axi_rlast   (s_axi_rlast),
        .s_axi_rvalid  (port_rvalid),
        .s_axi_rready  (s_axi_rready),
        // core clock domain
        .clk           (port_core_clk),
        .rst           (rst),
        .cfg_map_limit (cfg_map_limit),
        .cfg_port_urgent(cfg_port_urgent),
        .cfg_urgent_qos_en(cfg_urgent_qos_en),
        .cfg_urgent_qos(cfg_urgent_qos),
        .cfg_ctrl_en   (cfg_ctrl_en),
        .rd_req_valid  (rd_req_valid),
        .rd_req_ready  (rd_req_ready),
        .rd_req_laddr  (rd_req_laddr),
        .rd_req_id     (rd_req_id),
        .rd_req_qos    (rd_req_qos),
        .rd_req_urgent (rd_req_urgent),
        .rd_req_meta   (rd_req_meta),
        .rd_req_decerr (rd_req_decerr),
        .wr_req_valid  (wr_req_valid),
        .wr_req_ready  (wr_req_ready),
        .wr_req_laddr  (wr_req_laddr),
        .wr_req_qos    (wr_req_qos),
        .wr_req_data   (wr_req_data),
        .wr_req_strb   (wr_req_strb),
        .wr_req_rmw    (wr_req_rmw),
        .rsp_valid     (rsp_valid),
        .rsp_ready     (rsp_ready),
        .rsp_data      (rsp_data),
        .rsp_id        (rsp_id),
        .rsp_meta      (rsp_meta),
        .rsp_uerr      (rsp_uerr),
        .rsp_decerr    (rsp_decerr),
        .rsp_line_done (rsp_line_done),
        .port_stop     (port_stop),
        .port_idle     (port_idle),
        .s_axi_req_pend(s_axi_req_pend)
    );

    // AMBA AXI4, A3.1.2: a slave drives BVALID and RVALID low during reset, from the edge at
    // which ARESETn falls. The port's own reset arrives through its synchronizer two port
    // cycles later, so the outputs are also masked by the pin itself (a static reset net; no
    // timing path of the port logic goes through it).
    assign s_axi_bvalid = port_bvalid & s_axi_aresetn;
    assign s_axi_rvalid = port_rvalid & s_axi_aresetn;

    // The port's core side may be clock gated: its wake request is synchronized on the
    // free-running core clock.
    fl_sync_bit #(
        .WIDTH  (1),
        .STAGES (2)
    ) u_wake_sync (
        .clk    (core_clk),
        .rst    (rst),
        .d      (s_axi_req_pend),
        .q      (port_wake)
    );

    // Not reset: the chain follows QREQn through the reset (the core reset synchronizer holds
    // rst for its two stages after core_rst_n rises), so the Q-channel leaves reset in STOPPED
    // or EXIT by the level of QREQn at the reset exit.
    fl_sync_bit #(
        .WIDTH      (1),
        .STAGES     (2),
        .RESET_VALUE(1'b1)
    ) u_qreq_sync (
        .clk    (core_clk),
        .rst    (1'b0),
        .d      (s_qreq_n),
        .q      (s_qreq_n_sync)
    );

endmodule
