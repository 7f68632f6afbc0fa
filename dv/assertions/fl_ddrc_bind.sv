// fl_ddrc_bind: the protocol checkers of fl_ddrc, bound into every fl_ddrc instance by the
// bind directive at the end of this file (ports connect by name to fl_ddrc's ports and wires).
// - one fl_axi_chk per AXI port on its port clock, disabled by the raw ARESETn, the port's
//   synchronized reset or the core reset synchronized to the port clock (it resets the port
//   side of the port's FIFOs: transactions outstanding at a core reset are lost): bound into
//   each fl_ddrc_port at the end of this file (both synchronizers are inside the port
//   subsystem);
// - fl_dfi_chk is not bound here: the testbench wrapper instantiates it on the DFI pins with
//   the latencies the testbench programmed (dv/tb/fl_ddrc_tb.sv);
// - fl_qch_chk on the Q-channel pins: the port channels (each with its port's AXI4 handshakes)
//   and the controller channel (with every port's handshakes); its reset rule is judged from
//   the core reset pin, the other rules are off while the pin or the synchronized reset is;
// - fl_apb_chk on the APB4 slave, APB clock;
// - fl_freq_chk on the frequency-change handshake and the Q-channel denial while it is busy;
// - one rule of the internal interfaces (architecture document, "Transaction queues"): a WR of
//   write-queue entry i never goes on the command bus while q_fill[i] says that the entry's
//   next command is its fill RD (the WR flag and the tag are read inside fl_ddrc_cmd).
// Compile with rtl/include on the include path; the common cells' checkers are bound
// separately by fl_cells_bind.sv.
module fl_ddrc_bind #(
    parameter integer NUM_PORTS   = 6,
    parameter integer AXI_DATA_W  = 128,
    parameter integer AXI_ID_W    = 8,
    parameter integer AXI_ADDR_W  = 40,
    parameter integer PORT_RD_OUT = 16,
    parameter integer PORT_WR_OUT = 16,
    parameter integer NUM_RANKS   = 2,
    parameter integer BG_W        = 2,
    parameter integer BA_W        = 2,
    parameter integer WB_LINES    = 32,
    parameter integer ROB_DEPTH   = 64
) (
    // AXI4 ports
    input wire [NUM_PORTS-1:0]              s_axi_aclk,
    input wire [NUM_PORTS-1:0]              s_axi_aresetn,
    input wire [NUM_PORTS*AXI_ID_W-1:0]     s_axi_awid,
    input wire [NUM_PORTS*AXI_ADDR_W-1:0]   s_axi_awaddr,
    input wire [NUM_PORTS*8-1:0]            s_axi_awlen,
    input wire [NUM_PORTS*3-1:0]            s_axi_awsize,
    input wire [NUM_PORTS*2-1:0]            s_axi_awburst,
    input wire [NUM_PORTS-1:0]              s_axi_awlock,
    input wire [NUM_PORTS*4-1:0]            s_axi_awcache,
    input wire [NUM_PORTS*3-1:0]            s_axi_awprot,
    input wire [NUM_PORTS*4-1:0]            s_axi_awqos,
    input wire [NUM_PORTS-1:0]              s_axi_awvalid,
    input wire [NUM_PORTS-1:0]              s_axi_awready,
    input wire [NUM_PORTS*AXI_DATA_W-1:0]   s_axi_wdata,
    input wire [NUM_PORTS*AXI_DATA_W/8-1:0] s_axi_wstrb,
    input wire [NUM_PORTS-1:0]              s_axi_wlast,
    input wire [NUM_PORTS-1:0]              s_axi_wvalid,
    input wire [NUM_PORTS-1:0]              s_axi_wready,
    input wire [NUM_PORTS*AXI_ID_W-1:0]     s_axi_bid,
    input wire [NUM_PORTS*2-1:0]            s_axi_bresp,
    input wire [NUM_PORTS-1:0]              s_axi_bvalid,
    input wire [NUM_PORTS-1:0]              s_axi_bready,
    input wire [NUM_PORTS*AXI_ID_W-1:0]     s_axi_arid,
    input wire [NUM_PORTS*AXI_ADDR_W-1:0]   s_axi_araddr,
    input wire [NUM_PORTS*8-1:0]            s_axi_arlen,
    input wire [NUM_PORTS*3-1:0]            s_axi_arsize,
    input wire [NUM_PORTS*2-1:0]            s_axi_arburst,
    input wire [NUM_PORTS-1:0]              s_axi_arlock,
    input wire [NUM_PORTS*4-1:0]            s_axi_arcache,
    input wire [NUM_PORTS*3-1:0]            s_axi_arprot,
    input wire [NUM_PORTS*4-1:0]            s_axi_arqos,
    input wire [NUM_PORTS-1:0]              s_axi_arurgent,
    input wire [NUM_PORTS-1:0]              s_axi_arvalid,
    input wire [NUM_PORTS-1:0]              s_axi_arready,
    input wire [NUM_PORTS*AXI_ID_W-1:0]     s_axi_rid,
    input wire [NUM_PORTS*AXI_DATA_W-1:0]   s_axi_rdata,
    input wire [NUM_PORTS*2-1:0]            s_axi_rresp,
    input wire [NUM_PORTS-1:0]              s_axi_rlast,
    input wire [NUM_PORTS-1:0]              s_axi_rvalid,
    input wire [NUM_PORTS-1:0]              s_axi_rready,
    // core clock and reset
    input wire                              core_clk,
    input wire                              core_rst_n,
    input wire                              rst,
    // Q-channels, at the pins
    input wire [NUM_PORTS-1:0]              s_qreq_n,
    input wire [NUM_PORTS-1:0]              s_qaccept_n,
    input wire [NUM_PORTS-1:0]              s_qdeny,
    input wire [NUM_PORTS-1:0]              s_qactive,
    input wire                              qreq_n,
    input wire                              qaccept_n,
    input wire                              qdeny,
    input wire                              qactive,
    // APB4
    input wire                              apb_pclk,
    input wire                              apb_presetn,
    input wire                              apb_rst,
    input wire                              s_apb_psel,
    input wire                              s_apb_penable,
    input wire                              s_apb_pwrite,
    input wire [11:0]                       s_apb_paddr,
    input wire [31:0]                       s_apb_pwdata,
    input wire [3:0]                        s_apb_pstrb,
    input wire [2:0]                        s_apb_pprot,
    input wire [31:0]                       s_apb_prdata,
    input wire                              s_apb_pready,
    input wire                              s_apb_pslverr,
    // DFI
    input wire [17:0]                       dfi_address_p0,
    input wire [17:0]                       dfi_address_p1,
    input wire [17:0]                       dfi_address_p2,
    input wire [17:0]                       dfi_address_p3,
    input wire [BA_W-1:0]                   dfi_bank_p0,
    input wire [BA_W-1:0]                   dfi_bank_p1,
    input wire [BA_W-1:0]                   dfi_bank_p2,
    input wire [BA_W-1:0]                   dfi_bank_p3,
    input wire [BG_W-1:0]                   dfi_bg_p0,
    input wire [BG_W-1:0]                   dfi_bg_p1,
    input wire [BG_W-1:0]                   dfi_bg_p2,
    input wire [BG_W-1:0]                   dfi_bg_p3,
    input wire                              dfi_act_n_p0,
    input wire                              dfi_act_n_p1,
    input wire                              dfi_act_n_p2,
    input wire                              dfi_act_n_p3,
    input wire [NUM_RANKS-1:0]              dfi_cs_n_p0,
    input wire [NUM_RANKS-1:0]              dfi_cs_n_p1,
    input wire [NUM_RANKS-1:0]              dfi_cs_n_p2,
    input wire [NUM_RANKS-1:0]              dfi_cs_n_p3,
    input wire [NUM_RANKS-1:0]              dfi_cke_p0,
    input wire [NUM_RANKS-1:0]              dfi_cke_p1,
    input wire [NUM_RANKS-1:0]              dfi_cke_p2,
    input wire [NUM_RANKS-1:0]              dfi_cke_p3,
    input wire [NUM_RANKS-1:0]              dfi_odt_p0,
    input wire [NUM_RANKS-1:0]              dfi_odt_p1,
    input wire [NUM_RANKS-1:0]              dfi_odt_p2,
    input wire [NUM_RANKS-1:0]              dfi_odt_p3,
    input wire                              dfi_wrdata_en_p0,
    input wire                              dfi_wrdata_en_p1,
    input wire                              dfi_wrdata_en_p2,
    input wire                              dfi_wrdata_en_p3,
    input wire                              dfi_rddata_en_p0,
    input wire                              dfi_rddata_en_p1,
    input wire                              dfi_rddata_en_p2,
    input wire                              dfi_rddata_en_p3,
    // command bus and write queue (internal)
    input wire                              cmd_col_valid,
    input wire                              cmd_col_write,
    input wire [(1 + (($clog2(ROB_DEPTH) > $clog2(WB_LINES)) ? $clog2(ROB_DEPTH) :
                     $clog2(WB_LINES))) - 1:0] cmd_col_tag,
    input wire [WB_LINES-1:0]               wq_fill,
    // frequency change (fl_power_freq through fl_power)
    input wire                              freq_busy,
    input wire                              freq_init_start,
    input wire [4:0]                        dfi_frequency,
    input wire [NUM_RANKS-1:0]              rank_sr,
    input wire [NUM_RANKS-1:0]              dfi_dram_clk_disable
);

    localparam integer WB_W = $clog2(WB_LINES);

    wire core_chk_rst = rst || !core_rst_n;
    wire apb_chk_rst  = apb_rst || !apb_presetn;

    // ---------------------------------------------------------------- Q-channels
    // Port channel p covers port p; the controller channel covers every port.
    function automatic [NUM_PORTS*NUM_PORTS-1:0] diag_map(input integer unused);
        integer i;
        begin
            diag_map = {NUM_PORTS * NUM_PORTS{1'b0}};
            for (i = 0; i < NUM_PORTS; i = i + 1) begin
                diag_map[i*NUM_PORTS+i] = 1'b1;
            end
        end
    endfunction

    localparam [NUM_PORTS*NUM_PORTS-1:0] PORT_DIAG = diag_map(0);

    fl_qch_chk #(
        .N        (NUM_PORTS),
        .NUM_PORTS(NUM_PORTS),
        .PORT_MAP (PORT_DIAG)
    ) u_qch_port_chk (
        .clk      (core_clk),
        .rst_n    (core_rst_n),
        .rst      (core_chk_rst),
        .qreq_n   (s_qreq_n),
        .qaccept_n(s_qaccept_n),
        .qdeny    (s_qdeny),
        .qactive  (s_qactive),
        .aclk     (s_axi_aclk),
        .aresetn  (s_axi_aresetn),
        .arvalid  (s_axi_arvalid),
        .arready  (s_axi_arready),
        .rvalid   (s_axi_rvalid),
        .rready   (s_axi_rready),
        .rlast    (s_axi_rlast),
        .awvalid  (s_axi_awvalid),
        .awready  (s_axi_awready),
        .wvalid   (s_axi_wvalid),
        .wready   (s_axi_wready),
        .wlast    (s_axi_wlast),
        .bvalid   (s_axi_bvalid),
        .bready   (s_axi_bready)
    );

    fl_qch_chk #(
        .N        (1),
        .NUM_PORTS(NUM_PORTS),
        .PORT_MAP ({NUM_PORTS{1'b1}})
    ) u_qch_ctrl_chk (
        .clk      (core_clk),
        .rst_n    (core_rst_n),
        .rst      (core_chk_rst),
        .qreq_n   (qreq_n),
        .qaccept_n(qaccept_n),
        .qdeny    (qdeny),
        .qactive  (qactive),
        .aclk     (s_axi_aclk),
        .aresetn  (s_axi_aresetn),
        .arvalid  (s_axi_arvalid),
        .arready  (s_axi_arready),
        .rvalid   (s_axi_rvalid),
        .rready   (s_axi_rready),
        .rlast    (s_axi_rlast),
        .awvalid  (s_axi_awvalid),
        .awready  (s_axi_awready),
        .wvalid   (s_axi_wvalid),
        .wready   (s_axi_wready),
        .wlast    (s_axi_wlast),
        .bvalid   (s_axi_bvalid),
        .bready   (s_axi_bready)
    );

    // ---------------------------------------------------------------- frequency change
    fl_freq_chk #(
        .NUM_PORTS(NUM_PORTS),
        .NUM_RANKS(NUM_RANKS)
    ) u_freq_chk (
        .clk             (core_clk),
        .rst             (core_chk_rst),
        .freq_busy       (freq_busy),
        .freq_init_start (freq_init_start),
        .dfi_frequency   (dfi_frequency),
        .rank_sr         (rank_sr),
        .dram_clk_disable(dfi_dram_clk_disable),
        .cs_n            ({dfi_cs_n_p3, dfi_cs_n_p2, dfi_cs_n_p1, dfi_cs_n_p0}),
        .s_qaccept_n     (s_qaccept_n),
        .qaccept_n       (qaccept_n)
    );

    // ---------------------------------------------------------------- internal interfaces
    // The WR tag is the write-buffer line = write-queue entry index.
    a_wr_not_fill :
    assert property (@(posedge core_clk) disable iff (core_chk_rst)
        cmd_col_valid && cmd_col_write |-> !wq_fill[cmd_col_tag[WB_W-1:0]])
    else $error("fl_ddrc_bind: WR of write-queue entry %0d while its q_fill is set",
                cmd_col_tag[WB_W-1:0]);

    // ---------------------------------------------------------------- APB4
    fl_apb_chk #(
        .ADDR_W(12),
        .DATA_W(32)
    ) u_apb_chk (
        .pclk   (apb_pclk),
        .rst    (apb_chk_rst),
        .psel   (s_apb_psel),
        .penable(s_apb_penable),
        .pwrite (s_apb_pwrite),
        .paddr  (s_apb_paddr),
        .pwdata (s_apb_pwdata),
        .pstrb  (s_apb_pstrb),
        .pprot  (s_apb_pprot),
        .prdata (s_apb_prdata),
        .pready (s_apb_pready),
        .pslverr(s_apb_pslverr)
    );

endmodule

bind fl_ddrc fl_ddrc_bind #(
    .NUM_PORTS  (NUM_PORTS),
    .AXI_DATA_W (AXI_DATA_W),
    .AXI_ID_W   (AXI_ID_W),
    .AXI_ADDR_W (AXI_ADDR_W),
    .PORT_RD_OUT(PORT_RD_OUT),
    .PORT_WR_OUT(PORT_WR_OUT),
    .NUM_RANKS  (NUM_RANKS),
    .BG_W       (BG_W),
    .BA_W       (BA_W),
    .WB_LINES   (WB_LINES),
    .ROB_DEPTH  (ROB_DEPTH)
) u_ddrc_chk (
    .cmd_col_write(u_cmd.cmd_col_write),
    .cmd_col_tag  (u_cmd.cmd_col_tag),
    .*
);

bind fl_ddrc_port fl_axi_chk #(
    .AXI_DATA_W(AXI_DATA_W),
    .AXI_ID_W  (AXI_ID_W),
    .AXI_ADDR_W(AXI_ADDR_W),
    .RD_OUT    (RD_OUT),
    .WR_OUT    (WR_OUT)
) u_axi_chk (
    .aclk    (s_axi_aclk),
    .aresetn (s_axi_aresetn),
    .rst     (port_rst || port_core_rst || !s_axi_aresetn),
    .awid    (s_axi_awid),
    .awaddr  (s_axi_awaddr),
    .awlen   (s_axi_awlen),
    .awsize  (s_axi_awsize),
    .awburst (s_axi_awburst),
    .awlock  (s_axi_awlock),
    .awcache (s_axi_awcache),
    .awprot  (s_axi_awprot),
    .awqos   (s_axi_awqos),
    .awvalid (s_axi_awvalid),
    .awready (s_axi_awready),
    .wdata   (s_axi_wdata),
    .wstrb   (s_axi_wstrb),
    .wlast   (s_axi_wlast),
    .wvalid  (s_axi_wvalid),
    .wready  (s_axi_wready),
    .bid     (s_axi_bid),
    .bresp   (s_axi_bresp),
    .bvalid  (s_axi_bvalid),
    .bready  (s_axi_bready),
    .arid    (s_axi_arid),
    .araddr  (s_axi_araddr),
    .arlen   (s_axi_arlen),
    .arsize  (s_axi_arsize),
    .arburst (s_axi_arburst),
    .arlock  (s_axi_arlock),
    .arcache (s_axi_arcache),
    .arprot  (s_axi_arprot),
    .arqos   (s_axi_arqos),
    .arurgent(s_axi_arurgent),
    .arvalid (s_axi_arvalid),
    .arready (s_axi_arready),
    .rid     (s_axi_rid),
    .rdata   (s_axi_rdata),
    .rresp   (s_axi_rresp),
    .rlast   (s_axi_rlast),
    .rvalid  (s_axi_rvalid),
    .rready  (s_axi_rready)
);
