// fl_ddrc_tb: top-level testbench wrapper of fl_ddrc for cocotb (Verilator).
// Instantiates fl_ddrc with its parameters and exposes six AXI4 port groups with the prefixes
// s_axi_p0_ .. s_axi_p5_ for cocotbext-axi (groups at or above NUM_PORTS are tied off: inputs
// ignored, outputs zero), the APB4 group, the Q-channels, the DFI group with its per-phase
// names, and the clocks. ARUSER (one bit) carries the display-urgent sideband s_axi_arurgent.
// For the DFI PHY model it also packs the DFI outputs of one core cycle into a few vectors
// (fewer simulator accesses per cycle): tb_dfi_cmd (command group of the four phases),
// tb_dfi_den (data enables), tb_dfi_wr (write data and masks), tb_dfi_act (the cycle has a
// command, an enable, ODT, or a CKE/RESET_n change) and tb_cycle (core cycles since time 0).
// The PHY model drives read data through tb_dfi_rddata and tb_dfi_rddata_valid.
// Assertions are off from time 0 until the system reset has reached every synchronized reset
// (core reset input low for ASSERT_ARM_CYCLES core cycles): before that the design and the
// checkers' reference state are random (random initial state) and no rule applies. From then
// on they stay on, through every later reset: each checker judges its reset rules against the
// reset its interface defines. tb_assert_on shows the state; the tests fail if it is not on at
// the end of a reset.
// The DFI checker sits here on the DFI pins, with the latencies the testbench programmed
// (tb_exp_*), not the design's active timing set. tb_grant records the arbiter's grants for
// the reference model (grant order is the ordering point of same-line accesses).
// No logic of the design is modelled here.
`timescale 1ns / 1ps

module fl_ddrc_tb #(
    parameter integer NUM_PORTS   = 6,
    parameter integer AXI_DATA_W  = 128,
    parameter integer AXI_ID_W    = 8,
    parameter integer AXI_ADDR_W  = 40,
    parameter integer PORT_RD_OUT = 16,
    parameter integer PORT_WR_OUT = 16,
    parameter integer DQ_W        = 64,
    parameter integer NUM_RANKS   = 2,
    parameter integer BG_W        = 2,
    parameter integer BA_W        = 2,
    parameter integer ROW_W       = 16,
    parameter integer COL_W       = 10,
    parameter integer RDQ_DEPTH   = 32,
    parameter integer WB_LINES    = 32,
    parameter integer ROB_DEPTH   = 64,
    parameter integer DEVICE_X16  = 0
) (
    // ---------------------------------------------------------------- AXI4 port 0
    input  wire                    s_axi_p0_aclk,
    input  wire                    s_axi_p0_aresetn,
    input  wire [AXI_ID_W-1:0]     s_axi_p0_awid,
    input  wire [AXI_ADDR_W-1:0]   s_axi_p0_awaddr,
    input  wire [7:0]              s_axi_p0_awlen,
    input  wire [2:0]              s_axi_p0_awsize,
    input  wire [1:0]              s_axi_p0_awburst,
    input  wire                    s_axi_p0_awlock,
    input  wire [3:0]              s_axi_p0_awcache,
    input  wire [2:0]              s_axi_p0_awprot,
    input  wire [3:0]              s_axi_p0_awqos,
    input  wire                    s_axi_p0_awvalid,
    output wire                    s_axi_p0_awready,
    input  wire [AXI_DATA_W-1:0]   s_axi_p0_wdata,
    input  wire [AXI_DATA_W/8-1:0] s_axi_p0_wstrb,
    input  wire                    s_axi_p0_wlast,
    input  wire                    s_axi_p0_wvalid,
    output wire                    s_axi_p0_wready,
    output wire [AXI_ID_W-1:0]     s_axi_p0_bid,
    output wire [1:0]              s_axi_p0_bresp,
    output wire                    s_axi_p0_bvalid,
    input  wire                    s_axi_p0_bready,
    input  wire [AXI_ID_W-1:0]     s_axi_p0_arid,
    input  wire [AXI_ADDR_W-1:0]   s_axi_p0_araddr,
    input  wire [7:0]              s_axi_p0_arlen,
    input  wire [2:0]              s_axi_p0_arsize,
    input  wire [1:0]              s_axi_p0_arburst,
    input  wire                    s_axi_p0_arlock,
    input  wire [3:0]              s_axi_p0_arcache,
    input  wire [2:0]              s_axi_p0_arprot,
    input  wire [3:0]              s_axi_p0_arqos,
    input  wire                    s_axi_p0_aruser,
    input  wire                    s_axi_p0_arvalid,
    output wire                    s_axi_p0_arready,
    output wire [AXI_ID_W-1:0]     s_axi_p0_rid,
    output wire [AXI_DATA_W-1:0]   s_axi_p0_rdata,
    output wire [1:0]              s_axi_p0_rresp,
    output wire                    s_axi_p0_rlast,
    output wire                    s_axi_p0_rvalid,
    input  wire                    s_axi_p0_rready,
    // ---------------------------------------------------------------- AXI4 port 1
    input  wire                    s_axi_p1_aclk,
    input  wire                    s_axi_p1_aresetn,
    input  wire [AXI_ID_W-1:0]     s_axi_p1_awid,
    input  wire [AXI_ADDR_W-1:0]   s_axi_p1_awaddr,
    input  wire [7:0]              s_axi_p1_awlen,
    input  wire [2:0]              s_axi_p1_awsize,
    input  wire [1:0]              s_axi_p1_awburst,
    input  wire                    s_axi_p1_awlock,
    input  wire [3:0]              s_axi_p1_awcache,
    input  wire [2:0]              s_axi_p1_awprot,
    input  wire [3:0]              s_axi_p1_awqos,
    input  wire                    s_axi_p1_awvalid,
    output wire                    s_axi_p1_awready,
    input  wire [AXI_DATA_W-1:0]   s_axi_p1_wdata,
    input  wire [AXI_DATA_W/8-1:0] s_axi_p1_wstrb,
    input  wire                    s_axi_p1_wlast,
    input  wire                    s_axi_p1_wvalid,
    output wire                    s_axi_p1_wready,
    output wire [AXI_ID_W-1:0]     s_axi_p1_bid,
    output wire [1:0]              s_axi_p1_bresp,
    output wire                    s_axi_p1_bvalid,
    input  wire                    s_axi_p1_bready,
    input  wire [AXI_ID_W-1:0]     s_axi_p1_arid,
    input  wire [AXI_ADDR_W-1:0]   s_axi_p1_araddr,
    input  wire [7:0]              s_axi_p1_arlen,
    input  wire [2:0]              s_axi_p1_arsize,
    input  wire [1:0]              s_axi_p1_arburst,
    input  wire                    s_axi_p1_arlock,
    input  wire [3:0]              s_axi_p1_arcache,
    input  wire [2:0]              s_axi_p1_arprot,
    input  wire [3:0]              s_axi_p1_arqos,
    input  wire                    s_axi_p1_aruser,
    input  wire                    s_axi_p1_arvalid,
    output wire                    s_axi_p1_arready,
    output wire [AXI_ID_W-1:0]     s_axi_p1_rid,
    output wire [AXI_DATA_W-1:0]   s_axi_p1_rdata,
    output wire [1:0]              s_axi_p1_rresp,
    output wire                    s_axi_p1_rlast,
    output wire                    s_axi_p1_rvalid,
    input  wire                    s_axi_p1_rready,
    // ---------------------------------------------------------------- AXI4 port 2
    input  wire                    s_axi_p2_aclk,
    input  wire                    s_axi_p2_aresetn,
    input  wire [AXI_ID_W-1:0]     s_axi_p2_awid,
    input  wire [AXI_ADDR_W-1:0]   s_axi_p2_awaddr,
    input  wire [7:0]              s_axi_p2_awlen,
    input  wire [2:0]              s_axi_p2_awsize,
    input  wire [1:0]              s_axi_p2_awburst,
    input  wire                    s_axi_p2_awlock,
    input  wire [3:0]              s_axi_p2_awcache,
    input  wire [2:0]              s_axi_p2_awprot,
    input  wire [3:0]              s_axi_p2_awqos,
    input  wire                    s_axi_p2_awvalid,
    output wire                    s_axi_p2_awready,
    input  wire [AXI_DATA_W-1:0]   s_axi_p2_wdata,
    input  wire [AXI_DATA_W/8-1:0] s_axi_p2_wstrb,
    input  wire                    s_axi_p2_wlast,
    input  wire                    s_axi_p2_wvalid,
    output wire                    s_axi_p2_wready,
    output wire [AXI_ID_W-1:0]     s_axi_p2_bid,
    output wire [1:0]              s_axi_p2_bresp,
    output wire                    s_axi_p2_bvalid,
    input  wire                    s_axi_p2_bready,
    input  wire [AXI_ID_W-1:0]     s_axi_p2_arid,
    input  wire [AXI_ADDR_W-1:0]   s_axi_p2_araddr,
    input  wire [7:0]              s_axi_p2_arlen,
    input  wire [2:0]              s_axi_p2_arsize,
    input  wire [1:0]              s_axi_p2_arburst,
    input  wire                    s_axi_p2_arlock,
    input  wire [3:0]              s_axi_p2_arcache,
    input  wire [2:0]              s_axi_p2_arprot,
    input  wire [3:0]              s_axi_p2_arqos,
    input  wire                    s_axi_p2_aruser,
    input  wire                    s_axi_p2_arvalid,
    output wire                    s_axi_p2_arready,
    output wire [AXI_ID_W-1:0]     s_axi_p2_rid,
    output wire [AXI_DATA_W-1:0]   s_axi_p2_rdata,
    output wire [1:0]              s_axi_p2_rresp,
    output wire                    s_axi_p2_rlast,
    output wire                    s_axi_p2_rvalid,
    input  wire                    s_axi_p2_rready,
    // ---------------------------------------------------------------- AXI4 port 3
    input  wire                    s_axi_p3_aclk,
    input  wire                    s_axi_p3_aresetn,
    input  wire [AXI_ID_W-1:0]     s_axi_p3_awid,
    input  wire [AXI_ADDR_W-1:0]   s_axi_p3_awaddr,
    input  wire [7:0]              s_axi_p3_awlen,
    input  wire [2:0]              s_axi_p3_awsize,
    input  wire [1:0]              s_axi_p3_awburst,
    input  wire                    s_axi_p3_awlock,
    input  wire [3:0]              s_axi_p3_awcache,
    input  wire [2:0]              s_axi_p3_awprot,
    input  wire [3:0]              s_axi_p3_awqos,
    input  wire                    s_axi_p3_awvalid,
    output wire                    s_axi_p3_awready,
    input  wire [AXI_DATA_W-1:0]   s_axi_p3_wdata,
    input  wire [AXI_DATA_W/8-1:0] s_axi_p3_wstrb,
    input  wire                    s_axi_p3_wlast,
    input  wire                    s_axi_p3_wvalid,
    output wire                    s_axi_p3_wready,
    output wire [AXI_ID_W-1:0]     s_axi_p3_bid,
    output wire [1:0]              s_axi_p3_bresp,
    output wire                    s_axi_p3_bvalid,
    input  wire                    s_axi_p3_bready,
    input  wire [AXI_ID_W-1:0]     s_axi_p3_arid,
    input  wire [AXI_ADDR_W-1:0]   s_axi_p3_araddr,
    input  wire [7:0]              s_axi_p3_arlen,
    input  wire [2:0]              s_axi_p3_arsize,
    input  wire [1:0]              s_axi_p3_arburst,
    input  wire                    s_axi_p3_arlock,
    input  wire [3:0]              s_axi_p3_arcache,
    input  wire [2:0]              s_axi_p3_arprot,
    input  wire [3:0]              s_axi_p3_arqos,
    input  wire                    s_axi_p3_aruser,
    input  wire                    s_axi_p3_arvalid,
    output wire                    s_axi_p3_arready,
    output wire [AXI_ID_W-1:0]     s_axi_p3_rid,
    output wire [AXI_DATA_W-1:0]   s_axi_p3_rdata,
    output wire [1:0]              s_axi_p3_rresp,
    output wire                    s_axi_p3_rlast,
    output wire                    s_axi_p3_rvalid,
    input  wire                    s_axi_p3_rready,
    // ---------------------------------------------------------------- AXI4 port 4
    input  wire                    s_axi_p4_aclk,
    input  wire                    s_axi_p4_aresetn,
    input  wire [AXI_ID_W-1:0]     s_axi_p4_awid,
    input  wire [AXI_ADDR_W-1:0]   s_axi_p4_awaddr,
    input  wire [7:0]              s_axi_p4_awlen,
    input  wire [2:0]              s_axi_p4_awsize,
    input  wire [1:0]              s_axi_p4_awburst,
    input  wire                    s_axi_p4_awlock,
    input  wire [3:0]              s_axi_p4_awcache,
    input  wire [2:0]              s_axi_p4_awprot,
    input  wire [3:0]              s_axi_p4_awqos,
    input  wire                    s_axi_p4_awvalid,
    output wire                    s_axi_p4_awready,
    input  wire [AXI_DATA_W-1:0]   s_axi_p4_wdata,
    input  wire [AXI_DATA_W/8-1:0] s_axi_p4_wstrb,
    input  wire                    s_axi_p4_wlast,
    input  wire                    s_axi_p4_wvalid,
    output wire                    s_axi_p4_wready,
    output wire [AXI_ID_W-1:0]     s_axi_p4_bid,
    output wire [1:0]              s_axi_p4_bresp,
    output wire                    s_axi_p4_bvalid,
    input  wire                    s_axi_p4_bready,
    input  wire [AXI_ID_W-1:0]     s_axi_p4_arid,
    input  wire [AXI_ADDR_W-1:0]   s_axi_p4_araddr,
    input  wire [7:0]              s_axi_p4_arlen,
    input  wire [2:0]              s_axi_p4_arsize,
    input  wire [1:0]              s_axi_p4_arburst,
    input  wire                    s_axi_p4_arlock,
    input  wire [3:0]              s_axi_p4_arcache,
    input  wire [2:0]              s_axi_p4_arprot,
    input  wire [3:0]              s_axi_p4_arqos,
    input  wire                    s_axi_p4_aruser,
    input  wire                    s_axi_p4_arvalid,
    output wire                    s_axi_p4_arready,
    output wire [AXI_ID_W-1:0]     s_axi_p4_rid,
    output wire [AXI_DATA_W-1:0]   s_axi_p4_rdata,
    output wire [1:0]              s_axi_p4_rresp,
    output wire                    s_axi_p4_rlast,
    output wire                    s_axi_p4_rvalid,
    input  wire                    s_axi_p4_rready,
    // ---------------------------------------------------------------- AXI4 port 5
    input  wire                    s_axi_p5_aclk,
    input  wire                    s_axi_p5_aresetn,
    input  wire [AXI_ID_W-1:0]     s_axi_p5_awid,
    input  wire [AXI_ADDR_W-1:0]   s_axi_p5_awaddr,
    input  wire [7:0]              s_axi_p5_awlen,
    input  wire [2:0]              s_axi_p5_awsize,
    input  wire [1:0]              s_axi_p5_awburst,
    input  wire                    s_axi_p5_awlock,
    input  wire [3:0]              s_axi_p5_awcache,
    input  wire [2:0]              s_axi_p5_awprot,
    input  wire [3:0]              s_axi_p5_awqos,
    input  wire                    s_axi_p5_awvalid,
    output wire                    s_axi_p5_awready,
    input  wire [AXI_DATA_W-1:0]   s_axi_p5_wdata,
    input  wire [AXI_DATA_W/8-1:0] s_axi_p5_wstrb,
    input  wire                    s_axi_p5_wlast,
    input  wire                    s_axi_p5_wvalid,
    output wire                    s_axi_p5_wready,
    output wire [AXI_ID_W-1:0]     s_axi_p5_bid,
    output wire [1:0]              s_axi_p5_bresp,
    output wire                    s_axi_p5_bvalid,
    input  wire                    s_axi_p5_bready,
    input  wire [AXI_ID_W-1:0]     s_axi_p5_arid,
    input  wire [AXI_ADDR_W-1:0]   s_axi_p5_araddr,
    input  wire [7:0]              s_axi_p5_arlen,
    input  wire [2:0]              s_axi_p5_arsize,
    input  wire [1:0]              s_axi_p5_arburst,
    input  wire                    s_axi_p5_arlock,
    input  wire [3:0]              s_axi_p5_arcache,
    input  wire [2:0]              s_axi_p5_arprot,
    input  wire [3:0]              s_axi_p5_arqos,
    input  wire                    s_axi_p5_aruser,
    input  wire                    s_axi_p5_arvalid,
    output wire                    s_axi_p5_arready,
    output wire [AXI_ID_W-1:0]     s_axi_p5_rid,
    output wire [AXI_DATA_W-1:0]   s_axi_p5_rdata,
    output wire [1:0]              s_axi_p5_rresp,
    output wire                    s_axi_p5_rlast,
    output wire                    s_axi_p5_rvalid,
    input  wire                    s_axi_p5_rready,
    // ---------------------------------------------------------------- Q-channels
    input  wire [NUM_PORTS-1:0]    s_qreq_n,
    output wire [NUM_PORTS-1:0]    s_qaccept_n,
    output wire [NUM_PORTS-1:0]    s_qdeny,
    output wire [NUM_PORTS-1:0]    s_qactive,
    input  wire                    qreq_n,
    output wire                    qaccept_n,
    output wire                    qdeny,
    output wire                    qactive,
    // ---------------------------------------------------------------- core clock and reset
    input  wire                    core_clk,
    input  wire                    core_rst_n,
    // ---------------------------------------------------------------- APB4
    input  wire                    apb_pclk,
    input  wire                    apb_presetn,
    input  wire                    s_apb_psel,
    input  wire                    s_apb_penable,
    input  wire                    s_apb_pwrite,
    input  wire [11:0]             s_apb_paddr,
    input  wire [31:0]             s_apb_pwdata,
    input  wire [3:0]              s_apb_pstrb,
    input  wire [2:0]              s_apb_pprot,
    output wire [31:0]             s_apb_prdata,
    output wire                    s_apb_pready,
    output wire                    s_apb_pslverr,
    output wire                    irq,
    // ---------------------------------------------------------------- DFI outputs
    output wire [17:0]             dfi_address_p0,
    output wire [17:0]             dfi_address_p1,
    output wire [17:0]             dfi_address_p2,
    output wire [17:0]             dfi_address_p3,
    output wire [BA_W-1:0]         dfi_bank_p0,
    output wire [BA_W-1:0]         dfi_bank_p1,
    output wire [BA_W-1:0]         dfi_bank_p2,
    output wire [BA_W-1:0]         dfi_bank_p3,
    output wire [BG_W-1:0]         dfi_bg_p0,
    output wire [BG_W-1:0]         dfi_bg_p1,
    output wire [BG_W-1:0]         dfi_bg_p2,
    output wire [BG_W-1:0]         dfi_bg_p3,
    output wire                    dfi_act_n_p0,
    output wire                    dfi_act_n_p1,
    output wire                    dfi_act_n_p2,
    output wire                    dfi_act_n_p3,
    output wire [NUM_RANKS-1:0]    dfi_cs_n_p0,
    output wire [NUM_RANKS-1:0]    dfi_cs_n_p1,
    output wire [NUM_RANKS-1:0]    dfi_cs_n_p2,
    output wire [NUM_RANKS-1:0]    dfi_cs_n_p3,
    output wire [NUM_RANKS-1:0]    dfi_cke_p0,
    output wire [NUM_RANKS-1:0]    dfi_cke_p1,
    output wire [NUM_RANKS-1:0]    dfi_cke_p2,
    output wire [NUM_RANKS-1:0]    dfi_cke_p3,
    output wire [NUM_RANKS-1:0]    dfi_odt_p0,
    output wire [NUM_RANKS-1:0]    dfi_odt_p1,
    output wire [NUM_RANKS-1:0]    dfi_odt_p2,
    output wire [NUM_RANKS-1:0]    dfi_odt_p3,
    output wire                    dfi_reset_n_p0,
    output wire                    dfi_reset_n_p1,
    output wire                    dfi_reset_n_p2,
    output wire                    dfi_reset_n_p3,
    output wire                    dfi_wrdata_en_p0,
    output wire                    dfi_wrdata_en_p1,
    output wire                    dfi_wrdata_en_p2,
    output wire                    dfi_wrdata_en_p3,
    output wire [2*(DQ_W+8)-1:0]   dfi_wrdata_p0,
    output wire [2*(DQ_W+8)-1:0]   dfi_wrdata_p1,
    output wire [2*(DQ_W+8)-1:0]   dfi_wrdata_p2,
    output wire [2*(DQ_W+8)-1:0]   dfi_wrdata_p3,
    output wire [2*(DQ_W+8)/8-1:0] dfi_wrdata_mask_p0,
    output wire [2*(DQ_W+8)/8-1:0] dfi_wrdata_mask_p1,
    output wire [2*(DQ_W+8)/8-1:0] dfi_wrdata_mask_p2,
    output wire [2*(DQ_W+8)/8-1:0] dfi_wrdata_mask_p3,
    output wire                    dfi_rddata_en_p0,
    output wire                    dfi_rddata_en_p1,
    output wire                    dfi_rddata_en_p2,
    output wire                    dfi_rddata_en_p3,
    output wire                    dfi_init_start,
    output wire [4:0]              dfi_frequency,
    input  wire                    dfi_init_complete,
    output wire                    dfi_ctrlupd_req,
    input  wire                    dfi_ctrlupd_ack,
    input  wire                    dfi_phyupd_req,
    input  wire [1:0]              dfi_phyupd_type,
    output wire                    dfi_phyupd_ack,
    output wire                    dfi_lp_ctrl_req,
    output wire                    dfi_lp_data_req,
    output wire [3:0]              dfi_lp_wakeup,
    input  wire                    dfi_lp_ack,
    output wire [NUM_RANKS-1:0]    dfi_dram_clk_disable,
    // ---------------------------------------------------------------- PHY model access
    input  wire [4*2*(DQ_W+8)-1:0] tb_dfi_rddata,       // phase k at [k*2*(DQ_W+8) +: ...]
    input  wire [3:0]              tb_dfi_rddata_valid, // bit k: phase k
    output wire [4*(20+BA_W+BG_W+3*NUM_RANKS)-1:0] tb_dfi_cmd,
    output wire [7:0]              tb_dfi_den,          // [3:0] wrdata_en, [7:4] rddata_en
    output wire [4*(2*(DQ_W+8)+2*(DQ_W+8)/8)-1:0] tb_dfi_wr,
    output wire                    tb_dfi_act,
    output wire [63:0]             tb_cycle,
    output wire                    tb_assert_on,
    // ---------------------------------------------------------------- checker inputs
    input  wire [15:0]             tb_exp_cwl,          // CWL the testbench programmed (nCK)
    input  wire [15:0]             tb_exp_wrlat,        // tphy_wrlat programmed (nCK)
    input  wire [15:0]             tb_exp_rden,         // trddata_en programmed (nCK)
    input  wire                    tb_exp_init_done,    // the testbench saw STATUS.init_done
    // ---------------------------------------------------------------- reference model access
    output wire [127:0]            tb_grant,            // arbiter grants, see below
    output wire [95:0]             tb_full_cycles       // cycles with ROB, read queue, buffer full
);

    // Packed command phase, LSB first: address[17:0], bank, bg, act_n, cs_n, cke, odt, reset_n.
    localparam integer CMD_W = 18 + BA_W + BG_W + 1 + 3 * NUM_RANKS + 1;
    localparam integer DFI_DATA_W = 2 * (DQ_W + 8);
    localparam integer NP = NUM_PORTS;
    localparam integer IW = AXI_ID_W;
    localparam integer AW = AXI_ADDR_W;
    localparam integer DW = AXI_DATA_W;
    localparam integer SW = AXI_DATA_W / 8;

    // ------------------------------------------------------------------ flattened AXI buses
    wire [NP-1:0] ax_aclk;
    wire [NP-1:0] ax_aresetn;
    wire [NP*IW-1:0] ax_awid;
    wire [NP*AW-1:0] ax_awaddr;
    wire [NP*8-1:0] ax_awlen;
    wire [NP*3-1:0] ax_awsize;
    wire [NP*2-1:0] ax_awburst;
    wire [NP-1:0] ax_awlock;
    wire [NP*4-1:0] ax_awcache;
    wire [NP*3-1:0] ax_awprot;
    wire [NP*4-1:0] ax_awqos;
    wire [NP-1:0] ax_awvalid;
    wire [NP-1:0] ax_awready;
    wire [NP*DW-1:0] ax_wdata;
    wire [NP*SW-1:0] ax_wstrb;
    wire [NP-1:0] ax_wlast;
    wire [NP-1:0] ax_wvalid;
    wire [NP-1:0] ax_wready;
    wire [NP*IW-1:0] ax_bid;
    wire [NP*2-1:0] ax_bresp;
    wire [NP-1:0] ax_bvalid;
    wire [NP-1:0] ax_bready;
    wire [NP*IW-1:0] ax_arid;
    wire [NP*AW-1:0] ax_araddr;
    wire [NP*8-1:0] ax_arlen;
    wire [NP*3-1:0] ax_arsize;
    wire [NP*2-1:0] ax_arburst;
    wire [NP-1:0] ax_arlock;
    wire [NP*4-1:0] ax_arcache;
    wire [NP*3-1:0] ax_arprot;
    wire [NP*4-1:0] ax_arqos;
    wire [NP-1:0] ax_aruser;
    wire [NP-1:0] ax_arvalid;
    wire [NP-1:0] ax_arready;
    wire [NP*IW-1:0] ax_rid;
    wire [NP*DW-1:0] ax_rdata;
    wire [NP*2-1:0] ax_rresp;
    wire [NP-1:0] ax_rlast;
    wire [NP-1:0] ax_rvalid;
    wire [NP-1:0] ax_rready;

    // Port groups 0..5: groups below NUM_PORTS are connected, the others tied off.
    generate
        if (0 < NP) begin : g_port0
            assign ax_aclk[0] = s_axi_p0_aclk;
            assign ax_aresetn[0] = s_axi_p0_aresetn;
            assign ax_awid[0*IW +: IW] = s_axi_p0_awid;
            assign ax_awaddr[0*AW +: AW] = s_axi_p0_awaddr;
            assign ax_awlen[0*8 +: 8] = s_axi_p0_awlen;
            assign ax_awsize[0*3 +: 3] = s_axi_p0_awsize;
            assign ax_awburst[0*2 +: 2] = s_axi_p0_awburst;
            assign ax_awlock[0] = s_axi_p0_awlock;
            assign ax_awcache[0*4 +: 4] = s_axi_p0_awcache;
            assign ax_awprot[0*3 +: 3] = s_axi_p0_awprot;
            assign ax_awqos[0*4 +: 4] = s_axi_p0_awqos;
            assign ax_awvalid[0] = s_axi_p0_awvalid;
            assign s_axi_p0_awready = ax_awready[0];
            assign ax_wdata[0*DW +: DW] = s_axi_p0_wdata;
            assign ax_wstrb[0*SW +: SW] = s_axi_p0_wstrb;
            assign ax_wlast[0] = s_axi_p0_wlast;
            assign ax_wvalid[0] = s_axi_p0_wvalid;
            assign s_axi_p0_wready = ax_wready[0];
            assign s_axi_p0_bid = ax_bid[0*IW +: IW];
            assign s_axi_p0_bresp = ax_bresp[0*2 +: 2];
            assign s_axi_p0_bvalid = ax_bvalid[0];
            assign ax_bready[0] = s_axi_p0_bready;
            assign ax_arid[0*IW +: IW] = s_axi_p0_arid;
            assign ax_araddr[0*AW +: AW] = s_axi_p0_araddr;
            assign ax_arlen[0*8 +: 8] = s_axi_p0_arlen;
            assign ax_arsize[0*3 +: 3] = s_axi_p0_arsize;
            assign ax_arburst[0*2 +: 2] = s_axi_p0_arburst;
            assign ax_arlock[0] = s_axi_p0_arlock;
            assign ax_arcache[0*4 +: 4] = s_axi_p0_arcache;
            assign ax_arprot[0*3 +: 3] = s_axi_p0_arprot;
            assign ax_arqos[0*4 +: 4] = s_axi_p0_arqos;
            assign ax_aruser[0] = s_axi_p0_aruser;
            assign ax_arvalid[0] = s_axi_p0_arvalid;
            assign s_axi_p0_arready = ax_arready[0];
            assign s_axi_p0_rid = ax_rid[0*IW +: IW];
            assign s_axi_p0_rdata = ax_rdata[0*DW +: DW];
            assign s_axi_p0_rresp = ax_rresp[0*2 +: 2];
            assign s_axi_p0_rlast = ax_rlast[0];
            assign s_axi_p0_rvalid = ax_rvalid[0];
            assign ax_rready[0] = s_axi_p0_rready;
        end else begin : g_tie0
            assign s_axi_p0_awready = 1'b0;
            assign s_axi_p0_wready = 1'b0;
            assign s_axi_p0_bid = '0;
            assign s_axi_p0_bresp = '0;
            assign s_axi_p0_bvalid = 1'b0;
            assign s_axi_p0_arready = 1'b0;
            assign s_axi_p0_rid = '0;
            assign s_axi_p0_rdata = '0;
            assign s_axi_p0_rresp = '0;
            assign s_axi_p0_rlast = 1'b0;
            assign s_axi_p0_rvalid = 1'b0;
        end
        if (1 < NP) begin : g_port1
            assign ax_aclk[1] = s_axi_p1_aclk;
            assign ax_aresetn[1] = s_axi_p1_aresetn;
            assign ax_awid[1*IW +: IW] = s_axi_p1_awid;
            assign ax_awaddr[1*AW +: AW] = s_axi_p1_awaddr;
            assign ax_awlen[1*8 +: 8] = s_axi_p1_awlen;
            assign ax_awsize[1*3 +: 3] = s_axi_p1_awsize;
            assign ax_awburst[1*2 +: 2] = s_axi_p1_awburst;
            assign ax_awlock[1] = s_axi_p1_awlock;
            assign ax_awcache[1*4 +: 4] = s_axi_p1_awcache;
            assign ax_awprot[1*3 +: 3] = s_axi_p1_awprot;
            assign ax_awqos[1*4 +: 4] = s_axi_p1_awqos;
            assign ax_awvalid[1] = s_axi_p1_awvalid;
            assign s_axi_p1_awready = ax_awready[1];
            assign ax_wdata[1*DW +: DW] = s_axi_p1_wdata;
            assign ax_wstrb[1*SW +: SW] = s_axi_p1_wstrb;
            assign ax_wlast[1] = s_axi_p1_wlast;
            assign ax_wvalid[1] = s_axi_p1_wvalid;
            assign s_axi_p1_wready = ax_wready[1];
            assign s_axi_p1_bid = ax_bid[1*IW +: IW];
            assign s_axi_p1_bresp = ax_bresp[1*2 +: 2];
            assign s_axi_p1_bvalid = ax_bvalid[1];
            assign ax_bready[1] = s_axi_p1_bready;
            assign ax_arid[1*IW +: IW] = s_axi_p1_arid;
            assign ax_araddr[1*AW +: AW] = s_axi_p1_araddr;
            assign ax_arlen[1*8 +: 8] = s_axi_p1_arlen;
            assign ax_arsize[1*3 +: 3] = s_axi_p1_arsize;
            assign ax_arburst[1*2 +: 2] = s_axi_p1_arburst;
            assign ax_arlock[1] = s_axi_p1_arlock;
            assign ax_arcache[1*4 +: 4] = s_axi_p1_arcache;
            assign ax_arprot[1*3 +: 3] = s_axi_p1_arprot;
            assign ax_arqos[1*4 +: 4] = s_axi_p1_arqos;
            assign ax_aruser[1] = s_axi_p1_aruser;
            assign ax_arvalid[1] = s_axi_p1_arvalid;
            assign s_axi_p1_arready = ax_arready[1];
            assign s_axi_p1_rid = ax_rid[1*IW +: IW];
            assign s_axi_p1_rdata = ax_rdata[1*DW +: DW];
            assign s_axi_p1_rresp = ax_rresp[1*2 +: 2];
            assign s_axi_p1_rlast = ax_rlast[1];
            assign s_axi_p1_rvalid = ax_rvalid[1];
            assign ax_rready[1] = s_axi_p1_rready;
        end else begin : g_tie1
            assign s_axi_p1_awready = 1'b0;
            assign s_axi_p1_wready = 1'b0;
            assign s_axi_p1_bid = '0;
            assign s_axi_p1_bresp = '0;
            assign s_axi_p1_bvalid = 1'b0;
            assign s_axi_p1_arready = 1'b0;
            assign s_axi_p1_rid = '0;
            assign s_axi_p1_rdata = '0;
            assign s_axi_p1_rresp = '0;
            assign s_axi_p1_rlast = 1'b0;
            assign s_axi_p1_rvalid = 1'b0;
        end
        if (2 < NP) begin : g_port2
            assign ax_aclk[2] = s_axi_p2_aclk;
            assign ax_aresetn[2] = s_axi_p2_aresetn;
            assign ax_awid[2*IW +: IW] = s_axi_p2_awid;
            assign ax_awaddr[2*AW +: AW] = s_axi_p2_awaddr;
            assign ax_awlen[2*8 +: 8] = s_axi_p2_awlen;
            assign ax_awsize[2*3 +: 3] = s_axi_p2_awsize;
            assign ax_awburst[2*2 +: 2] = s_axi_p2_awburst;
            assign ax_awlock[2] = s_axi_p2_awlock;
            assign ax_awcache[2*4 +: 4] = s_axi_p2_awcache;
            assign ax_awprot[2*3 +: 3] = s_axi_p2_awprot;
            assign ax_awqos[2*4 +: 4] = s_axi_p2_awqos;
            assign ax_awvalid[2] = s_axi_p2_awvalid;
            assign s_axi_p2_awready = ax_awready[2];
            assign ax_wdata[2*DW +: DW] = s_axi_p2_wdata;
            assign ax_wstrb[2*SW +: SW] = s_axi_p2_wstrb;
            assign ax_wlast[2] = s_axi_p2_wlast;
            assign ax_wvalid[2] = s_axi_p2_wvalid;
            assign s_axi_p2_wready = ax_wready[2];
            assign s_axi_p2_bid = ax_bid[2*IW +: IW];
            assign s_axi_p2_bresp = ax_bresp[2*2 +: 2];
            assign s_axi_p2_bvalid = ax_bvalid[2];
            assign ax_bready[2] = s_axi_p2_bready;
            assign ax_arid[2*IW +: IW] = s_axi_p2_arid;
            assign ax_araddr[2*AW +: AW] = s_axi_p2_araddr;
            assign ax_arlen[2*8 +: 8] = s_axi_p2_arlen;
            assign ax_arsize[2*3 +: 3] = s_axi_p2_arsize;
            assign ax_arburst[2*2 +: 2] = s_axi_p2_arburst;
            assign ax_arlock[2] = s_axi_p2_arlock;
            assign ax_arcache[2*4 +: 4] = s_axi_p2_arcache;
            assign ax_arprot[2*3 +: 3] = s_axi_p2_arprot;
            assign ax_arqos[2*4 +: 4] = s_axi_p2_arqos;
            assign ax_aruser[2] = s_axi_p2_aruser;
            assign ax_arvalid[2] = s_axi_p2_arvalid;
            assign s_axi_p2_arready = ax_arready[2];
            assign s_axi_p2_rid = ax_rid[2*IW +: IW];
            assign s_axi_p2_rdata = ax_rdata[2*DW +: DW];
            assign s_axi_p2_rresp = ax_rresp[2*2 +: 2];
            assign s_axi_p2_rlast = ax_rlast[2];
            assign s_axi_p2_rvalid = ax_rvalid[2];
            assign ax_rready[2] = s_axi_p2_rready;
        end else begin : g_tie2
            assign s_axi_p2_awready = 1'b0;
            assign s_axi_p2_wready = 1'b0;
            assign s_axi_p2_bid = '0;
            assign s_axi_p2_bresp = '0;
            assign s_axi_p2_bvalid = 1'b0;
            assign s_axi_p2_arready = 1'b0;
            assign s_axi_p2_rid = '0;
            assign s_axi_p2_rdata = '0;
            assign s_axi_p2_rresp = '0;
            assign s_axi_p2_rlast = 1'b0;
            assign s_axi_p2_rvalid = 1'b0;
        end
        if (3 < NP) begin : g_port3
            assign ax_aclk[3] = s_axi_p3_aclk;
            assign ax_aresetn[3] = s_axi_p3_aresetn;
            assign ax_awid[3*IW +: IW] = s_axi_p3_awid;
            assign ax_awaddr[3*AW +: AW] = s_axi_p3_awaddr;
            assign ax_awlen[3*8 +: 8] = s_axi_p3_awlen;
            assign ax_awsize[3*3 +: 3] = s_axi_p3_awsize;
            assign ax_awburst[3*2 +: 2] = s_axi_p3_awburst;
            assign ax_awlock[3] = s_axi_p3_awlock;
            assign ax_awcache[3*4 +: 4] = s_axi_p3_awcache;
            assign ax_awprot[3*3 +: 3] = s_axi_p3_awprot;
            assign ax_awqos[3*4 +: 4] = s_axi_p3_awqos;
            assign ax_awvalid[3] = s_axi_p3_awvalid;
            assign s_axi_p3_awready = ax_awready[3];
            assign ax_wdata[3*DW +: DW] = s_axi_p3_wdata;
            assign ax_wstrb[3*SW +: SW] = s_axi_p3_wstrb;
            assign ax_wlast[3] = s_axi_p3_wlast;
            assign ax_wvalid[3] = s_axi_p3_wvalid;
            assign s_axi_p3_wready = ax_wready[3];
            assign s_axi_p3_bid = ax_bid[3*IW +: IW];
            assign s_axi_p3_bresp = ax_bresp[3*2 +: 2];
            assign s_axi_p3_bvalid = ax_bvalid[3];
            assign ax_bready[3] = s_axi_p3_bready;
            assign ax_arid[3*IW +: IW] = s_axi_p3_arid;
            assign ax_araddr[3*AW +: AW] = s_axi_p3_araddr;
            assign ax_arlen[3*8 +: 8] = s_axi_p3_arlen;
            assign ax_arsize[3*3 +: 3] = s_axi_p3_arsize;
            assign ax_arburst[3*2 +: 2] = s_axi_p3_arburst;
            assign ax_arlock[3] = s_axi_p3_arlock;
            assign ax_arcache[3*4 +: 4] = s_axi_p3_arcache;
            assign ax_arprot[3*3 +: 3] = s_axi_p3_arprot;
            assign ax_arqos[3*4 +: 4] = s_axi_p3_arqos;
            assign ax_aruser[3] = s_axi_p3_aruser;
            assign ax_arvalid[3] = s_axi_p3_arvalid;
            assign s_axi_p3_arready = ax_arready[3];
            assign s_axi_p3_rid = ax_rid[3*IW +: IW];
            assign s_axi_p3_rdata = ax_rdata[3*DW +: DW];
            assign s_axi_p3_rresp = ax_rresp[3*2 +: 2];
            assign s_axi_p3_rlast = ax_rlast[3];
            assign s_axi_p3_rvalid = ax_rvalid[3];
            assign ax_rready[3] = s_axi_p3_rready;
        end else begin : g_tie3
            assign s_axi_p3_awready = 1'b0;
            assign s_axi_p3_wready = 1'b0;
            assign s_axi_p3_bid = '0;
            assign s_axi_p3_bresp = '0;
            assign s_axi_p3_bvalid = 1'b0;
            assign s_axi_p3_arready = 1'b0;
            assign s_axi_p3_rid = '0;
            assign s_axi_p3_rdata = '0;
            assign s_axi_p3_rresp = '0;
            assign s_axi_p3_rlast = 1'b0;
            assign s_axi_p3_rvalid = 1'b0;
        end
        if (4 < NP) begin : g_port4
            assign ax_aclk[4] = s_axi_p4_aclk;
            assign ax_aresetn[4] = s_axi_p4_aresetn;
            assign ax_awid[4*IW +: IW] = s_axi_p4_awid;
            assign ax_awaddr[4*AW +: AW] = s_axi_p4_awaddr;
            assign ax_awlen[4*8 +: 8] = s_axi_p4_awlen;
            assign ax_awsize[4*3 +: 3] = s_axi_p4_awsize;
            assign ax_awburst[4*2 +: 2] = s_axi_p4_awburst;
            assign ax_awlock[4] = s_axi_p4_awlock;
            assign ax_awcache[4*4 +: 4] = s_axi_p4_awcache;
            assign ax_awprot[4*3 +: 3] = s_axi_p4_awprot;
            assign ax_awqos[4*4 +: 4] = s_axi_p4_awqos;
            assign ax_awvalid[4] = s_axi_p4_awvalid;
            assign s_axi_p4_awready = ax_awready[4];
            assign ax_wdata[4*DW +: DW] = s_axi_p4_wdata;
            assign ax_wstrb[4*SW +: SW] = s_axi_p4_wstrb;
            assign ax_wlast[4] = s_axi_p4_wlast;
            assign ax_wvalid[4] = s_axi_p4_wvalid;
            assign s_axi_p4_wready = ax_wready[4];
            assign s_axi_p4_bid = ax_bid[4*IW +: IW];
            assign s_axi_p4_bresp = ax_bresp[4*2 +: 2];
            assign s_axi_p4_bvalid = ax_bvalid[4];
            assign ax_bready[4] = s_axi_p4_bready;
            assign ax_arid[4*IW +: IW] = s_axi_p4_arid;
            assign ax_araddr[4*AW +: AW] = s_axi_p4_araddr;
            assign ax_arlen[4*8 +: 8] = s_axi_p4_arlen;
            assign ax_arsize[4*3 +: 3] = s_axi_p4_arsize;
            assign ax_arburst[4*2 +: 2] = s_axi_p4_arburst;
            assign ax_arlock[4] = s_axi_p4_arlock;
            assign ax_arcache[4*4 +: 4] = s_axi_p4_arcache;
            assign ax_arprot[4*3 +: 3] = s_axi_p4_arprot;
            assign ax_arqos[4*4 +: 4] = s_axi_p4_arqos;
            assign ax_aruser[4] = s_axi_p4_aruser;
            assign ax_arvalid[4] = s_axi_p4_arvalid;
            assign s_axi_p4_arready = ax_arready[4];
            assign s_axi_p4_rid = ax_rid[4*IW +: IW];
            assign s_axi_p4_rdata = ax_rdata[4*DW +: DW];
            assign s_axi_p4_rresp = ax_rresp[4*2 +: 2];
            assign s_axi_p4_rlast = ax_rlast[4];
            assign s_axi_p4_rvalid = ax_rvalid[4];
            assign ax_rready[4] = s_axi_p4_rready;
        end else begin : g_tie4
            assign s_axi_p4_awready = 1'b0;
            assign s_axi_p4_wready = 1'b0;
            assign s_axi_p4_bid = '0;
            assign s_axi_p4_bresp = '0;
            assign s_axi_p4_bvalid = 1'b0;
            assign s_axi_p4_arready = 1'b0;
            assign s_axi_p4_rid = '0;
            assign s_axi_p4_rdata = '0;
            assign s_axi_p4_rresp = '0;
            assign s_axi_p4_rlast = 1'b0;
            assign s_axi_p4_rvalid = 1'b0;
        end
        if (5 < NP) begin : g_port5
            assign ax_aclk[5] = s_axi_p5_aclk;
            assign ax_aresetn[5] = s_axi_p5_aresetn;
            assign ax_awid[5*IW +: IW] = s_axi_p5_awid;
            assign ax_awaddr[5*AW +: AW] = s_axi_p5_awaddr;
            assign ax_awlen[5*8 +: 8] = s_axi_p5_awlen;
            assign ax_awsize[5*3 +: 3] = s_axi_p5_awsize;
            assign ax_awburst[5*2 +: 2] = s_axi_p5_awburst;
            assign ax_awlock[5] = s_axi_p5_awlock;
            assign ax_awcache[5*4 +: 4] = s_axi_p5_awcache;
            assign ax_awprot[5*3 +: 3] = s_axi_p5_awprot;
            assign ax_awqos[5*4 +: 4] = s_axi_p5_awqos;
            assign ax_awvalid[5] = s_axi_p5_awvalid;
            assign s_axi_p5_awready = ax_awready[5];
            assign ax_wdata[5*DW +: DW] = s_axi_p5_wdata;
            assign ax_wstrb[5*SW +: SW] = s_axi_p5_wstrb;
            assign ax_wlast[5] = s_axi_p5_wlast;
            assign ax_wvalid[5] = s_axi_p5_wvalid;
            assign s_axi_p5_wready = ax_wready[5];
            assign s_axi_p5_bid = ax_bid[5*IW +: IW];
            assign s_axi_p5_bresp = ax_bresp[5*2 +: 2];
            assign s_axi_p5_bvalid = ax_bvalid[5];
            assign ax_bready[5] = s_axi_p5_bready;
            assign ax_arid[5*IW +: IW] = s_axi_p5_arid;
            assign ax_araddr[5*AW +: AW] = s_axi_p5_araddr;
            assign ax_arlen[5*8 +: 8] = s_axi_p5_arlen;
            assign ax_arsize[5*3 +: 3] = s_axi_p5_arsize;
            assign ax_arburst[5*2 +: 2] = s_axi_p5_arburst;
            assign ax_arlock[5] = s_axi_p5_arlock;
            assign ax_arcache[5*4 +: 4] = s_axi_p5_arcache;
            assign ax_arprot[5*3 +: 3] = s_axi_p5_arprot;
            assign ax_arqos[5*4 +: 4] = s_axi_p5_arqos;
            assign ax_aruser[5] = s_axi_p5_aruser;
            assign ax_arvalid[5] = s_axi_p5_arvalid;
            assign s_axi_p5_arready = ax_arready[5];
            assign s_axi_p5_rid = ax_rid[5*IW +: IW];
            assign s_axi_p5_rdata = ax_rdata[5*DW +: DW];
            assign s_axi_p5_rresp = ax_rresp[5*2 +: 2];
            assign s_axi_p5_rlast = ax_rlast[5];
            assign s_axi_p5_rvalid = ax_rvalid[5];
            assign ax_rready[5] = s_axi_p5_rready;
        end else begin : g_tie5
            assign s_axi_p5_awready = 1'b0;
            assign s_axi_p5_wready = 1'b0;
            assign s_axi_p5_bid = '0;
            assign s_axi_p5_bresp = '0;
            assign s_axi_p5_bvalid = 1'b0;
            assign s_axi_p5_arready = 1'b0;
            assign s_axi_p5_rid = '0;
            assign s_axi_p5_rdata = '0;
            assign s_axi_p5_rresp = '0;
            assign s_axi_p5_rlast = 1'b0;
            assign s_axi_p5_rvalid = 1'b0;
        end
    endgenerate

    // ------------------------------------------------------------------ PHY read data inputs
    wire [DFI_DATA_W-1:0] rddata_p [0:3];
    genvar gk;
    generate
        for (gk = 0; gk < 4; gk = gk + 1) begin : g_rd
            assign rddata_p[gk] = tb_dfi_rddata[gk*DFI_DATA_W +: DFI_DATA_W];
        end
    endgenerate

    // ------------------------------------------------------------------ design under test
    fl_ddrc #(
        .NUM_PORTS   (NUM_PORTS),
        .AXI_DATA_W  (AXI_DATA_W),
        .AXI_ID_W    (AXI_ID_W),
        .AXI_ADDR_W  (AXI_ADDR_W),
        .PORT_RD_OUT (PORT_RD_OUT),
        .PORT_WR_OUT (PORT_WR_OUT),
        .DQ_W        (DQ_W),
        .NUM_RANKS   (NUM_RANKS),
        .BG_W        (BG_W),
        .BA_W        (BA_W),
        .ROW_W       (ROW_W),
        .COL_W       (COL_W),
        .RDQ_DEPTH   (RDQ_DEPTH),
        .WB_LINES    (WB_LINES),
        .ROB_DEPTH   (ROB_DEPTH),
        .DEVICE_X16  (DEVICE_X16)
    ) u_ddrc (
        .s_axi_aclk            (ax_aclk),
        .s_axi_aresetn         (ax_aresetn),
        .s_axi_awid            (ax_awid),
        .s_axi_awaddr          (ax_awaddr),
        .s_axi_awlen           (ax_awlen),
        .s_axi_awsize          (ax_awsize),
        .s_axi_awburst         (ax_awburst),
        .s_axi_awlock          (ax_awlock),
        .s_axi_awcache         (ax_awcache),
        .s_axi_awprot          (ax_awprot),
        .s_axi_awqos           (ax_awqos),
        .s_axi_awvalid         (ax_awvalid),
        .s_axi_awready         (ax_awready),
        .s_axi_wdata           (ax_wdata),
        .s_axi_wstrb           (ax_wstrb),
        .s_axi_wlast           (ax_wlast),
        .s_axi_wvalid          (ax_wvalid),
        .s_axi_wready          (ax_wready),
        .s_axi_bid             (ax_bid),
        .s_axi_bresp           (ax_bresp),
        .s_axi_bvalid          (ax_bvalid),
        .s_axi_bready          (ax_bready),
        .s_axi_arid            (ax_arid),
        .s_axi_araddr          (ax_araddr),
        .s_axi_arlen           (ax_arlen),
        .s_axi_arsize          (ax_arsize),
        .s_axi_arburst         (ax_arburst),
        .s_axi_arlock          (ax_arlock),
        .s_axi_arcache         (ax_arcache),
        .s_axi_arprot          (ax_arprot),
        .s_axi_arqos           (ax_arqos),
        .s_axi_arurgent        (ax_aruser),
        .s_axi_arvalid         (ax_arvalid),
        .s_axi_arready         (ax_arready),
        .s_axi_rid             (ax_rid),
        .s_axi_rdata           (ax_rdata),
        .s_axi_rresp           (ax_rresp),
        .s_axi_rlast           (ax_rlast),
        .s_axi_rvalid          (ax_rvalid),
        .s_axi_rready          (ax_rready),
        .s_qreq_n              (s_qreq_n),
        .s_qaccept_n           (s_qaccept_n),
        .s_qdeny               (s_qdeny),
        .s_qactive             (s_qactive),
        .qreq_n                (qreq_n),
        .qaccept_n             (qaccept_n),
        .qdeny                 (qdeny),
        .qactive               (qactive),
        .core_clk              (core_clk),
        .core_rst_n            (core_rst_n),
        .test_en               (1'b0),
        .apb_pclk              (apb_pclk),
        .apb_presetn           (apb_presetn),
        .s_apb_psel            (s_apb_psel),
        .s_apb_penable         (s_apb_penable),
        .s_apb_pwrite          (s_apb_pwrite),
        .s_apb_paddr           (s_apb_paddr),
        .s_apb_pwdata          (s_apb_pwdata),
        .s_apb_pstrb           (s_apb_pstrb),
        .s_apb_pprot           (s_apb_pprot),
        .s_apb_prdata          (s_apb_prdata),
        .s_apb_pready          (s_apb_pready),
        .s_apb_pslverr         (s_apb_pslverr),
        .irq                   (irq),
        .dfi_address_p0        (dfi_address_p0),
        .dfi_address_p1        (dfi_address_p1),
        .dfi_address_p2        (dfi_address_p2),
        .dfi_address_p3        (dfi_address_p3),
        .dfi_bank_p0           (dfi_bank_p0),
        .dfi_bank_p1           (dfi_bank_p1),
        .dfi_bank_p2           (dfi_bank_p2),
        .dfi_bank_p3           (dfi_bank_p3),
        .dfi_bg_p0             (dfi_bg_p0),
        .dfi_bg_p1             (dfi_bg_p1),
        .dfi_bg_p2             (dfi_bg_p2),
        .dfi_bg_p3             (dfi_bg_p3),
        .dfi_act_n_p0          (dfi_act_n_p0),
        .dfi_act_n_p1          (dfi_act_n_p1),
        .dfi_act_n_p2          (dfi_act_n_p2),
        .dfi_act_n_p3          (dfi_act_n_p3),
        .dfi_cs_n_p0           (dfi_cs_n_p0),
        .dfi_cs_n_p1           (dfi_cs_n_p1),
        .dfi_cs_n_p2           (dfi_cs_n_p2),
        .dfi_cs_n_p3           (dfi_cs_n_p3),
        .dfi_cke_p0            (dfi_cke_p0),
        .dfi_cke_p1            (dfi_cke_p1),
        .dfi_cke_p2            (dfi_cke_p2),
        .dfi_cke_p3            (dfi_cke_p3),
        .dfi_odt_p0            (dfi_odt_p0),
        .dfi_odt_p1            (dfi_odt_p1),
        .dfi_odt_p2            (dfi_odt_p2),
        .dfi_odt_p3            (dfi_odt_p3),
        .dfi_reset_n_p0        (dfi_reset_n_p0),
        .dfi_reset_n_p1        (dfi_reset_n_p1),
        .dfi_reset_n_p2        (dfi_reset_n_p2),
        .dfi_reset_n_p3        (dfi_reset_n_p3),
        .dfi_wrdata_en_p0      (dfi_wrdata_en_p0),
        .dfi_wrdata_en_p1      (dfi_wrdata_en_p1),
        .dfi_wrdata_en_p2      (dfi_wrdata_en_p2),
        .dfi_wrdata_en_p3      (dfi_wrdata_en_p3),
        .dfi_wrdata_p0         (dfi_wrdata_p0),
        .dfi_wrdata_p1         (dfi_wrdata_p1),
        .dfi_wrdata_p2         (dfi_wrdata_p2),
        .dfi_wrdata_p3         (dfi_wrdata_p3),
        .dfi_wrdata_mask_p0    (dfi_wrdata_mask_p0),
        .dfi_wrdata_mask_p1    (dfi_wrdata_mask_p1),
        .dfi_wrdata_mask_p2    (dfi_wrdata_mask_p2),
        .dfi_wrdata_mask_p3    (dfi_wrdata_mask_p3),
        .dfi_rddata_en_p0      (dfi_rddata_en_p0),
        .dfi_rddata_en_p1      (dfi_rddata_en_p1),
        .dfi_rddata_en_p2      (dfi_rddata_en_p2),
        .dfi_rddata_en_p3      (dfi_rddata_en_p3),
        .dfi_rddata_p0         (rddata_p[0]),
        .dfi_rddata_p1         (rddata_p[1]),
        .dfi_rddata_p2         (rddata_p[2]),
        .dfi_rddata_p3         (rddata_p[3]),
        .dfi_rddata_valid_p0   (tb_dfi_rddata_valid[0]),
        .dfi_rddata_valid_p1   (tb_dfi_rddata_valid[1]),
        .dfi_rddata_valid_p2   (tb_dfi_rddata_valid[2]),
        .dfi_rddata_valid_p3   (tb_dfi_rddata_valid[3]),
        .dfi_init_start        (dfi_init_start),
        .dfi_frequency         (dfi_frequency),
        .dfi_init_complete     (dfi_init_complete),
        .dfi_ctrlupd_req       (dfi_ctrlupd_req),
        .dfi_ctrlupd_ack       (dfi_ctrlupd_ack),
        .dfi_phyupd_req        (dfi_phyupd_req),
        .dfi_phyupd_type       (dfi_phyupd_type),
        .dfi_phyupd_ack        (dfi_phyupd_ack),
        .dfi_lp_ctrl_req       (dfi_lp_ctrl_req),
        .dfi_lp_data_req       (dfi_lp_data_req),
        .dfi_lp_wakeup         (dfi_lp_wakeup),
        .dfi_lp_ack            (dfi_lp_ack),
        .dfi_dram_clk_disable  (dfi_dram_clk_disable)
    );

    // ------------------------------------------------------------------ PHY model access
    wire [CMD_W-1:0] cmd_p [0:3];
    assign cmd_p[0] = {dfi_reset_n_p0, dfi_odt_p0, dfi_cke_p0, dfi_cs_n_p0, dfi_act_n_p0,
                       dfi_bg_p0, dfi_bank_p0, dfi_address_p0};
    assign cmd_p[1] = {dfi_reset_n_p1, dfi_odt_p1, dfi_cke_p1, dfi_cs_n_p1, dfi_act_n_p1,
                       dfi_bg_p1, dfi_bank_p1, dfi_address_p1};
    assign cmd_p[2] = {dfi_reset_n_p2, dfi_odt_p2, dfi_cke_p2, dfi_cs_n_p2, dfi_act_n_p2,
                       dfi_bg_p2, dfi_bank_p2, dfi_address_p2};
    assign cmd_p[3] = {dfi_reset_n_p3, dfi_odt_p3, dfi_cke_p3, dfi_cs_n_p3, dfi_act_n_p3,
                       dfi_bg_p3, dfi_bank_p3, dfi_address_p3};
    assign tb_dfi_cmd = {cmd_p[3], cmd_p[2], cmd_p[1], cmd_p[0]};
    assign tb_dfi_den = {dfi_rddata_en_p3, dfi_rddata_en_p2, dfi_rddata_en_p1, dfi_rddata_en_p0,
                         dfi_wrdata_en_p3, dfi_wrdata_en_p2, dfi_wrdata_en_p1, dfi_wrdata_en_p0};
    assign tb_dfi_wr = {dfi_wrdata_mask_p3, dfi_wrdata_p3, dfi_wrdata_mask_p2, dfi_wrdata_p2,
                        dfi_wrdata_mask_p1, dfi_wrdata_p1, dfi_wrdata_mask_p0, dfi_wrdata_p0};

    // CKE and RESET_n of the last phase of the previous cycle, to see a change on phase 0.
    reg [NUM_RANKS-1:0] cke_p3_prev;
    reg                 reset_n_p3_prev;
    reg [63:0]          cycle_cnt;
    initial cycle_cnt = 64'd0;
    always @(posedge core_clk) begin
        cke_p3_prev     <= dfi_cke_p3;
        reset_n_p3_prev <= dfi_reset_n_p3;
        cycle_cnt       <= cycle_cnt + 64'd1;
    end
    assign tb_cycle = cycle_cnt;

    // Assertion gating (see header). 32 core cycles of reset cover two synchronizer stages in
    // every domain (8 APB cycles, 40 port cycles).
    localparam integer ASSERT_ARM_CYCLES = 32;
    reg     assert_on;
    integer rst_cycles;
    initial begin
        assert_on  = 1'b0;
        rst_cycles = 0;
        $assertoff;
    end
    always @(posedge core_clk) begin
        rst_cycles <= core_rst_n ? 0 :
            ((rst_cycles < ASSERT_ARM_CYCLES) ? rst_cycles + 1 : rst_cycles);
        if (!assert_on && !core_rst_n && (rst_cycles + 1 >= ASSERT_ARM_CYCLES)) begin
            assert_on <= 1'b1;
            $asserton;
        end
    end
    assign tb_assert_on = assert_on;

    // ------------------------------------------------------------------ arbiter grant record
    // Architecture document, "In-flight limits and ordering": the order of arbiter grants is the
    // order of same-line accesses (a read before a write granted in the same cycle). tb_grant
    // holds the grants of the latest core cycle that had one: [0] read granted, [4:1] its
    // requester, [5] its DECERR mark, [6] write granted, [10:7] its requester, [11] its rmw
    // flag, [12] some byte strobe set, [23:16] read ARID, [63:24] read line address,
    // [103:64] write line address, [127:112] count of such cycles modulo 2^16 (the monitor
    // sees a missed record by it).
    localparam integer GLA_W = AXI_ADDR_W - $clog2(DQ_W);
    initial begin
        if (GLA_W > 40 || AXI_ID_W > 8 || NUM_PORTS > 15) begin
            $fatal(1, "fl_ddrc_tb: grant record fields too narrow for this configuration");
        end
    end
    reg [15:0] grant_cnt;
    reg [111:0] grant_rec;
    initial begin
        grant_cnt = 16'd0;
        grant_rec = 112'd0;
    end
    always @(posedge core_clk) begin
        if (u_ddrc.u_req.a_rd_valid || u_ddrc.u_req.a_wr_valid) begin
            grant_cnt <= grant_cnt + 16'd1;
            grant_rec <= {8'd0, 40'(u_ddrc.u_req.a_wr_laddr), 40'(u_ddrc.u_req.a_rd_laddr),
                          8'(u_ddrc.u_req.a_rd_id), 3'd0, |u_ddrc.u_req.a_wr_strb,
                          u_ddrc.u_req.a_wr_rmw, 4'(u_ddrc.u_req.a_wr_req),
                          u_ddrc.u_req.a_wr_valid, u_ddrc.u_req.a_rd_decerr,
                          4'(u_ddrc.u_req.a_rd_req), u_ddrc.u_req.a_rd_valid};
        end
    end
    assign tb_grant = {grant_cnt, grant_rec};

    // Occupancy record for the tests' back-pressure checks: core cycles (since time 0, out of
    // reset) in which the arbiter had no free ROB entry [31:0], no read-queue credit [63:32],
    // no write-buffer credit [95:64].
    reg [31:0] rob_full_cnt;
    reg [31:0] rdq_full_cnt;
    reg [31:0] wb_full_cnt;
    initial begin
        rob_full_cnt = 32'd0;
        rdq_full_cnt = 32'd0;
        wb_full_cnt  = 32'd0;
    end
    always @(posedge core_clk) begin
        if (core_rst_n && !u_ddrc.rst) begin
            rob_full_cnt <= rob_full_cnt + {31'd0, !u_ddrc.u_req.rob_alloc_valid};
            rdq_full_cnt <= rdq_full_cnt + {31'd0, !u_ddrc.u_req.rdq_credit};
            wb_full_cnt  <= wb_full_cnt + {31'd0, !u_ddrc.u_req.wb_credit};
        end
    end
    assign tb_full_cycles = {wb_full_cnt, rdq_full_cnt, rob_full_cnt};

    // ------------------------------------------------------------------ DFI checker
    fl_dfi_chk #(
        .NUM_RANKS(NUM_RANKS),
        .BG_W     (BG_W),
        .BA_W     (BA_W)
    ) u_dfi_chk (
        .clk             (core_clk),
        .rst             (!core_rst_n || u_ddrc.rst),
        .init_done       (tb_exp_init_done),
        .exp_cwl         (tb_exp_cwl),
        .exp_wrlat       (tb_exp_wrlat),
        .exp_rden        (tb_exp_rden),
        .dfi_address_p0  (dfi_address_p0),
        .dfi_address_p1  (dfi_address_p1),
        .dfi_address_p2  (dfi_address_p2),
        .dfi_address_p3  (dfi_address_p3),
        .dfi_bank_p0     (dfi_bank_p0),
        .dfi_bank_p1     (dfi_bank_p1),
        .dfi_bank_p2     (dfi_bank_p2),
        .dfi_bank_p3     (dfi_bank_p3),
        .dfi_bg_p0       (dfi_bg_p0),
        .dfi_bg_p1       (dfi_bg_p1),
        .dfi_bg_p2       (dfi_bg_p2),
        .dfi_bg_p3       (dfi_bg_p3),
        .dfi_act_n_p0    (dfi_act_n_p0),
        .dfi_act_n_p1    (dfi_act_n_p1),
        .dfi_act_n_p2    (dfi_act_n_p2),
        .dfi_act_n_p3    (dfi_act_n_p3),
        .dfi_cs_n_p0     (dfi_cs_n_p0),
        .dfi_cs_n_p1     (dfi_cs_n_p1),
        .dfi_cs_n_p2     (dfi_cs_n_p2),
        .dfi_cs_n_p3     (dfi_cs_n_p3),
        .dfi_cke_p0      (dfi_cke_p0),
        .dfi_cke_p1      (dfi_cke_p1),
        .dfi_cke_p2      (dfi_cke_p2),
        .dfi_cke_p3      (dfi_cke_p3),
        .dfi_odt_p0      (dfi_odt_p0),
        .dfi_odt_p1      (dfi_odt_p1),
        .dfi_odt_p2      (dfi_odt_p2),
        .dfi_odt_p3      (dfi_odt_p3),
        .dfi_wrdata_en_p0(dfi_wrdata_en_p0),
        .dfi_wrdata_en_p1(dfi_wrdata_en_p1),
        .dfi_wrdata_en_p2(dfi_wrdata_en_p2),
        .dfi_wrdata_en_p3(dfi_wrdata_en_p3),
        .dfi_rddata_en_p0(dfi_rddata_en_p0),
        .dfi_rddata_en_p1(dfi_rddata_en_p1),
        .dfi_rddata_en_p2(dfi_rddata_en_p2),
        .dfi_rddata_en_p3(dfi_rddata_en_p3)
    );

    wire [NUM_RANKS-1:0] cs_all_n = dfi_cs_n_p0 & dfi_cs_n_p1 & dfi_cs_n_p2 & dfi_cs_n_p3;
    wire [NUM_RANKS-1:0] odt_any  = dfi_odt_p0 | dfi_odt_p1 | dfi_odt_p2 | dfi_odt_p3;
    wire cke_change = (dfi_cke_p0 != cke_p3_prev) || (dfi_cke_p1 != dfi_cke_p0) ||
                      (dfi_cke_p2 != dfi_cke_p1) || (dfi_cke_p3 != dfi_cke_p2);
    wire rst_change = (dfi_reset_n_p0 != reset_n_p3_prev) || (dfi_reset_n_p1 != dfi_reset_n_p0) ||
                      (dfi_reset_n_p2 != dfi_reset_n_p1) || (dfi_reset_n_p3 != dfi_reset_n_p2);
    assign tb_dfi_act = (~&cs_all_n) || (|tb_dfi_den) || (|odt_any) || cke_change || rst_change;

endmodule
