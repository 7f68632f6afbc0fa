// fl_ddrc: Flint-DDRC top level. NUM_PORTS AXI4 slave ports, each on its own clock, into one
// DDR4 channel behind a 1:4 DFI-style PHY interface; APB4 registers on their own clock; AMBA
// Q-channel per port and for the whole controller; one interrupt output.
// Latency: idle row-hit read, 11 core cycles plus the programmed read latency from the AR
// FIFO to the R FIFO (doc/architecture.rst). Throughput: one read and one write piece granted
// per cycle; one column and one row command per cycle on the DFI.
// Handshakes: AXI4 valid/ready per channel; APB4 PSEL/PENABLE/PREADY; DFI init, PHY update,
// controller update and low-power request/acknowledge; Q-channel QREQn/QACCEPTn/QDENY/QACTIVE.
// Multi-port buses are flattened, port p at [p*W +: W]. DFI buses are one port per phase.
// Clocks: s_axi_aclk[p], core_clk (= DFI clock), apb_pclk. Resets are active low, each
// synchronized in its own domain; a port reset may be asserted alone (the port drains).
// The interrupt output irq and the Q-channel outputs are synchronous to core_clk. test_en
// forces every clock gate on (scan); tie it to 0 in functional use.
module fl_ddrc #(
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
    // ---------------------------------------------------------------- AXI4 slave ports
    input  wire [NUM_PORTS-1:0]            s_axi_aclk,     // port clocks
    input  wire [NUM_PORTS-1:0]            s_axi_aresetn,  // port resets, active low
    input  wire [NUM_PORTS*AXI_ID_W-1:0]   s_axi_awid,
    input  wire [NUM_PORTS*AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [NUM_PORTS*8-1:0]          s_axi_awlen,
    input  wire [NUM_PORTS*3-1:0]          s_axi_awsize,
    input  wire [NUM_PORTS*2-1:0]          s_axi_awburst,
    input  wire [NUM_PORTS-1:0]            s_axi_awlock,
    input  wire [NUM_PORTS*4-1:0]          s_axi_awcache,
    input  wire [NUM_PORTS*3-1:0]          s_axi_awprot,
    input  wire [NUM_PORTS*4-1:0]          s_axi_awqos,
    input  wire [NUM_PORTS-1:0]            s_axi_awvalid,
    output wire [NUM_PORTS-1:0]            s_axi_awready,
    input  wire [NUM_PORTS*AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [NUM_PORTS*AXI_DATA_W/8-1:0] s_axi_wstrb,
    input  wire [NUM_PORTS-1:0]            s_axi_wlast,
    input  wire [NUM_PORTS-1:0]            s_axi_wvalid,
    output wire [NUM_PORTS-1:0]            s_axi_wready,
    output wire [NUM_PORTS*AXI_ID_W-1:0]   s_axi_bid,
    output wire [NUM_PORTS*2-1:0]          s_axi_bresp,
    output wire [NUM_PORTS-1:0]            s_axi_bvalid,
    input  wire [NUM_PORTS-1:0]            s_axi_bready,
    input  wire [NUM_PORTS*AXI_ID_W-1:0]   s_axi_arid,
    input  wire [NUM_PORTS*AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [NUM_PORTS*8-1:0]          s_axi_arlen,
    input  wire [NUM_PORTS*3-1:0]          s_axi_arsize,
    input  wire [NUM_PORTS*2-1:0]          s_axi_arburst,
    input  wire [NUM_PORTS-1:0]            s_axi_arlock,
    input  wire [NUM_PORTS*4-1:0]          s_axi_arcache,
    input  wire [NUM_PORTS*3-1:0]          s_axi_arprot,
    input  wire [NUM_PORTS*4-1:0]          s_axi_arqos,
    input  wire [NUM_PORTS-1:0]            s_axi_arurgent, // display read sideband, per AR
    input  wire [NUM_PORTS-1:0]            s_axi_arvalid,
    output wire [NUM_PORTS-1:0]            s_axi_arready,
    output wire [NUM_PORTS*AXI_ID_W-1:0]   s_axi_rid,
    output wire [NUM_PORTS*AXI_DATA_W-1:0] s_axi_rdata,
    output wire [NUM_PORTS*2-1:0]          s_axi_rresp,
    output wire [NUM_PORTS-1:0]            s_axi_rlast,
    output wire [NUM_PORTS-1:0]            s_axi_rvalid,
    input  wire [NUM_PORTS-1:0]            s_axi_rready,
    // ---------------------------------------------------------------- Q-channel per port
    input  wire [NUM_PORTS-1:0]            s_qreq_n,       // asynchronous, synchronized here
    output wire [NUM_PORTS-1:0]            s_qaccept_n,
    output wire [NUM_PORTS-1:0]            s_qdeny,
    output wire [NUM_PORTS-1:0]            s_qactive,
    // ---------------------------------------------------------------- Q-channel, controller
    input  wire                            qreq_n,
    output wire                            qaccept_n,
    output wire                            qdeny,
    output wire                            qactive,
    // ---------------------------------------------------------------- core clock and reset
    input  wire                            core_clk,
    input  wire                            core_rst_n,
    // Test enable of every clock gate (scan shift and capture: all gated clocks run); tie to 0
    // in functional use. Static; not synchronized.
    input  wire                            test_en,
    // ---------------------------------------------------------------- APB4 slave
    input  wire                            apb_pclk,
    input  wire                            apb_presetn,
    input  wire                            s_apb_psel,
    input  wire                            s_apb_penable,
    input  wire                            s_apb_pwrite,
    input  wire [11:0]                     s_apb_paddr,
    input  wire [31:0]                     s_apb_pwdata,
    input  wire [3:0]                      s_apb_pstrb,
    input  wire [2:0]                      s_apb_pprot,
    output wire [31:0]                     s_apb_prdata,
    output wire                            s_apb_pready,
    output wire                            s_apb_pslverr,
    // ---------------------------------------------------------------- interrupt
    output wire                            irq,
    // ---------------------------------------------------------------- DFI command, phase 0..3
    output wire [17:0]                     dfi_address_p0,
    output wire [17:0]                     dfi_address_p1,
    output wire [17:0]                     dfi_address_p2,
    output wire [17:0]                     dfi_address_p3,
    output wire [BA_W-1:0]                 dfi_bank_p0,
    output wire [BA_W-1:0]                 dfi_bank_p1,
    output wire [BA_W-1:0]                 dfi_bank_p2,
    output wire [BA_W-1:0]                 dfi_bank_p3,
    output wire [BG_W-1:0]                 dfi_bg_p0,
    output wire [BG_W-1:0]                 dfi_bg_p1,
    output wire [BG_W-1:0]                 dfi_bg_p2,
    output wire [BG_W-1:0]                 dfi_bg_p3,
    output wire                            dfi_act_n_p0,
    output wire                            dfi_act_n_p1,
    output wire                            dfi_act_n_p2,
    output wire                            dfi_act_n_p3,
    output wire [NUM_RANKS-1:0]            dfi_cs_n_p0,
    output wire [NUM_RANKS-1:0]            dfi_cs_n_p1,
    output wire [NUM_RANKS-1:0]            dfi_cs_n_p2,
    output wire [NUM_RANKS-1:0]            dfi_cs_n_p3,
    output wire [NUM_RANKS-1:0]            dfi_cke_p0,
    output wire [NUM_RANKS-1:0]            dfi_cke_p1,
    output wire [NUM_RANKS-1:0]            dfi_cke_p2,
    output wire [NUM_RANKS-1:0]            dfi_cke_p3,
    output wire [NUM_RANKS-1:0]            dfi_odt_p0,
    output wire [NUM_RANKS-1:0]            dfi_odt_p1,
    output wire [NUM_RANKS-1:0]            dfi_odt_p2,
    output wire [NUM_RANKS-1:0]            dfi_odt_p3,
    output wire                            dfi_reset_n_p0,
    output wire                            dfi_reset_n_p1,
    output wire                            dfi_reset_n_p2,
    output wire                            dfi_reset_n_p3,
    // ---------------------------------------------------------------- DFI write data
    output wire                            dfi_wrdata_en_p0,
    output wire                            dfi_wrdata_en_p1,
    output wire                            dfi_wrdata_en_p2,
    output wire                            dfi_wrdata_en_p3,
    output wire [2*(DQ_W+8)-1:0]           dfi_wrdata_p0,
    output wire [2*(DQ_W+8)-1:0]           dfi_wrdata_p1,
    output wire [2*(DQ_W+8)-1:0]           dfi_wrdata_p2,
    output wire [2*(DQ_W+8)-1:0]           dfi_wrdata_p3,
    output wire [2*(DQ_W+8)/8-1:0]         dfi_wrdata_mask_p0,
    output wire [2*(DQ_W+8)/8-1:0]         dfi_wrdata_mask_p1,
    output wire [2*(DQ_W+8)/8-1:0]         dfi_wrdata_mask_p2,
    output wire [2*(DQ_W+8)/8-1:0]         dfi_wrdata_mask_p3,
    // ---------------------------------------------------------------- DFI read data
    output wire                            dfi_rddata_en_p0,
    output wire                            dfi_rddata_en_p1,
    output wire                            dfi_rddata_en_p2,
    output wire                            dfi_rddata_en_p3,
    input  wire [2*(DQ_W+8)-1:0]           dfi_rddata_p0,
    input  wire [2*(DQ_W+8)-1:0]           dfi_rddata_p1,
    input  wire [2*(DQ_W+8)-1:0]           dfi_rddata_p2,
    input  wire [2*(DQ_W+8)-1:0]           dfi_rddata_p3,
    input  wire                            dfi_rddata_valid_p0,
    input  wire                            dfi_rddata_valid_p1,
    input  wire                            dfi_rddata_valid_p2,
    input  wire                            dfi_rddata_valid_p3,
    // ---------------------------------------------------------------- DFI status and update
    output wire                            dfi_init_start,
    input  wire                            dfi_init_complete,
    output wire [4:0]                      dfi_frequency,  // index of the active timing set
    output wire                            dfi_ctrlupd_req,
    input  wire                            dfi_ctrlupd_ack,
    input  wire                            dfi_phyupd_req,
    input  wire [1:0]                      dfi_phyupd_type,
    output wire                            dfi_phyupd_ack,
    // ---------------------------------------------------------------- DFI low power
    output wire                            dfi_lp_ctrl_req,
    output wire                            dfi_lp_data_req,
    output wire [3:0]                      dfi_lp_wakeup,
    input  wire                            dfi_lp_ack,
    output wire [NUM_RANKS-1:0]            dfi_dram_clk_disable
);

    `include "fl_defs.vh"

    // ------------------------------------------------------------------ derived constants
    localparam integer ECC_W = (DQ_W == 64) ? 8 : 7;
    localparam integer LINE_BYTES = DQ_W;
    localparam integer LINE_W = 8 * LINE_BYTES;
    localparam integer LINE_WORDS = 8;
    localparam integer OFF_BITS = $clog2(LINE_BYTES);
    localparam integer LADDR_W = AXI_ADDR_W - OFF_BITS;
    localparam integer RANK_W = 1;
    localparam integer RANK_BITS = (NUM_RANKS > 1) ? 1 : 0;
    localparam integer MAP_W = RANK_BITS + BG_W + BA_W + ROW_W + COL_W - 3;
    localparam integer BANK_W = RANK_W + BG_W + BA_W;
    localparam integer NBANK = 1 << BANK_W;
    localparam integer NREQ = NUM_PORTS + 1;
    localparam integer REQ_W = $clog2(NREQ);
    localparam integer ROB_W = $clog2(ROB_DEPTH);
    localparam integer WB_W = $clog2(WB_LINES);
    localparam integer RDQ_W = $clog2(RDQ_DEPTH);
    localparam integer TAG_W = 1 + ((ROB_W > WB_W) ? ROB_W : WB_W);
    localparam integer META_W = `FL_META_W;
    localparam integer TM_W = `FL_TM_W;
    localparam integer POS_W = 5;
    localparam integer PW_W = 4;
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
        if (NUM_PORTS < 1 || NUM_PORTS > 7) begin
            $error("fl_ddrc: NUM_PORTS must be 1..7 (%m)");
            $finish;
        end
        if (DQ_W != 64 && DQ_W != 32) begin
            $error("fl_ddrc: DQ_W must be 64 or 32 (%m)");
            $finish;
        end
        if (AXI_DATA_W > LINE_W || AXI_DATA_W < 32) begin
            $error("fl_ddrc: AXI_DATA_W must be 32..LINE_W bits (%m)");
            $finish;
        end
        if (NUM_RANKS != 1 && NUM_RANKS != 2) begin
            $error("fl_ddrc: NUM_RANKS must be 1 or 2 (%m)");
            $finish;
        end
        if ((1 << ROB_W) != ROB_DEPTH || (1 << WB_W) != WB_LINES || (1 << RDQ_W) != RDQ_DEPTH) begin
            $error("fl_ddrc: ROB_DEPTH, WB_LINES and RDQ_DEPTH must be powers of two (%m)");
            $finish;
        end
        if (MAP_W + OFF_BITS > AXI_ADDR_W) begin
            $error("fl_ddrc: AXI_ADDR_W too small for the DRAM geometry (%m)");
            $finish;
        end
    end

    // ------------------------------------------------------------------ resets
    wire                  rst;
    wire                  apb_rst;
    wire [NUM_PORTS-1:0]  port_rst;
    wire [NUM_PORTS-1:0]  port_core_rst;

    fl_rst_sync #(
        .STAGES(2)
    ) u_core_rst_sync (
        .clk      (core_clk),
        .rst_in_n (core_rst_n),
        .rst      (rst)
    );

    fl_rst_sync #(
        .STAGES(2)
    ) u_apb_rst_sync (
        .clk      (apb_pclk),
        .rst_in_n (apb_presetn),
        .rst      (apb_rst)
    );

    // ------------------------------------------------------------------ configuration
    wire [TM_W-1:0]               cfg_timing;
    wire [LADDR_W-1:0]            cfg_map_limit;
    wire [POS_W-1:0]              cfg_map_rank_pos;
    wire [POS_W-1:0]              cfg_map_bg_pos;
    wire [POS_W-1:0]              cfg_map_ba_pos;
    wire [POS_W-1:0]              cfg_map_row_pos;
    wire [POS_W-1:0]              cfg_map_col_pos;
    wire                          cfg_map_bg_xor_en;
    wire [POS_W-1:0]              cfg_map_bg_xor_pos;
    wire [NREQ*PW_W-1:0]          cfg_arb_weight;
    wire                          cfg_arb_qos_en;
    wire [7:0]                    cfg_arb_age_limit;
    wire [NUM_PORTS-1:0]          cfg_port_urgent;
    wire                          cfg_urgent_qos_en;
    wire [3:0]                    cfg_urgent_qos;
    wire [`FL_SCHED_MODE_W-1:0]   cfg_sched_mode;
    wire [7:0]                    cfg_wr_hi_wm;
    wire [7:0]                    cfg_wr_lo_wm;
    wire [7:0]                    cfg_sched_age_limit;
    wire                          cfg_sched_qos_en;
    wire [3:0]                    cfg_sched_qos_level;
    wire                          cfg_ap_en;
    wire [15:0]                   cfg_hist_period;
    wire [7:0]                    cfg_hist_hi_ratio;
    wire [7:0]                    cfg_hist_lo_ratio;
    wire                          cfg_ref_en;
    wire [3:0]                    cfg_ref_postpone_max;
    wire [`FL_FGR_W-1:0]          cfg_fgr_mode;
    wire                          cfg_zq_en;
    wire [15:0]                   cfg_zq_interval;
    wire                          cfg_ecc_en;
    wire                          cfg_inj_arm;
    wire [DQ_W-1:0]               cfg_inj_data_mask;
    wire [7:0]                    cfg_inj_ecc_mask;
    wire                          cfg_scrub_en;
    wire [15:0]                   cfg_scrub_interval;
    wire                          cfg_pd_en;
    wire [15:0]                   cfg_pd_idle;
    wire                          cfg_sr_en;
    wire [23:0]                   cfg_sr_idle;
    wire [15:0]                   cfg_q_timeout;
    wire                          cfg_cg_en;
    wire                          cfg_sw_sr_req;
    wire [3:0]                    cfg_lp_wakeup;
    wire [15:0]                   cfg_ctrlupd_interval;
    wire [511:0]                  cfg_init_seq;
    wire [3:0]                    cfg_init_len;
    wire                          cfg_init_start;
    wire                          cfg_train_en;
    wire                          cfg_ctrl_en;
    wire [15:0]                   cfg_ctrlupd_max;
    wire [7:0]                    cfg_ctrlupd_timeout;
    wire [255:0]                  cfg_apply_seq;
    wire [3:0]                    cfg_apply_len;
    wire                          cfg_apply_done;
    wire                          init_ready;
    wire                          init_seq_err;
    wire                          init_phy_lost;
    wire                          ctrlupd_err;
    // Ports take requests only after initialization and training (or with training off), so
    // that no user write is overwritten by the training pattern.
    wire                          port_accept_en = cfg_ctrl_en && init_ready;
    wire [4:0]                    cfg_map_row_w;
    wire [3:0]                    cfg_map_col_w;
    // An address-map apply is taken only with nothing outstanding anywhere in the controller.
    wire                          map_idle;
    // Post-apply mode-register list running (fl_init): the power manager enters no power-down
    // or self-refresh (hold_awake), and the scheduler issues only the sequencer's commands, as
    // before init_done (sched_run low).
    wire                          init_mrs_busy;
    // Frequency change (fl_power_freq inside fl_power; registers in fl_regs).
    wire                          cfg_freq_req;
    wire                          cfg_freq_target;
    wire [4:0]                    cfg_freq0;
    wire [4:0]                    cfg_freq1;
    wire [7:0]                    cfg_freq_timeout;
    wire                          freq_set_bad;
    wire                          init_list_owed;
    wire                          freq_busy;
    wire                          freq_active;
    wire                          freq_sel;
    wire                          freq_list;
    wire                          freq_load;
    wire                          ev_freq_done;
    wire                          ev_freq_refused;
    wire                          ev_freq_timeout;
    wire                          freq_ref_restart;
    wire                          freq_phy_busy;
    wire                          freq_init_start;
    wire                          init_dfi_start;
    // The PHY sees one dfi_init_start: initialization's, then the frequency change's.
    assign dfi_init_start = init_dfi_start || freq_init_start;
    // ODT maps (DFI datapath), ROB caps and urgent reservations (read admission): fl_regs.
    wire [NUM_RANKS*NUM_RANKS-1:0] cfg_odt_wr_map;
    wire [NUM_RANKS*NUM_RANKS-1:0] cfg_odt_rd_map;
    wire [NREQ*8-1:0]             cfg_rob_cap;
    wire [7:0]                    cfg_urgent_rob_rsv;
    wire [7:0]                    cfg_urgent_rdq_rsv;
    wire [NUM_PORTS*32-1:0]       cfg_bw_rd;
    wire [NUM_PORTS*32-1:0]       cfg_bw_wr;
    wire [7:0]                    cfg_urgent_grants;
    wire [15:0]                   cfg_urgent_window;
    wire [NUM_PORTS-1:0]          bw_ev_rd_grant;
    wire [NUM_PORTS-1:0]          bw_ev_wr_grant;
    wire [NUM_PORTS-1:0]          bw_ev_rd_held;
    wire [NUM_PORTS-1:0]          bw_ev_wr_held;

    // ------------------------------------------------------------------ internal buses
    // Port requests, flattened over NREQ requesters (index NUM_PORTS = maintenance).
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

    // ROB responses (shared payload, valid per requester).
    wire [NREQ-1:0]               rsp_valid;
    wire [NREQ-1:0]               rsp_ready;
    wire [LINE_W-1:0]             rsp_data;
    wire [AXI_ID_W-1:0]           rsp_id;
    wire [META_W-1:0]             rsp_meta;
    wire [LINE_WORDS-1:0]         rsp_uerr;
    wire                          rsp_decerr;
    wire                          rsp_cerr;
    // A line of requester k left its line buffer (the scrubber takes a line at rsp_valid).
    wire [NREQ-1:0]               rsp_line_done;

    // Arbiter grants.
    wire                          rob_alloc_valid;
    wire [ROB_W-1:0]              rob_alloc_idx;
    wire                          rob_alloc;
    wire                          rdq_credit;
    wire                          wb_credit;
    wire                          a_rd_valid;
    wire [REQ_W-1:0]              a_rd_req;
    wire [LADDR_W-1:0]            a_rd_laddr;
    wire [AXI_ID_W-1:0]           a_rd_id;
    wire [META_W-1:0]             a_rd_meta;
    wire                          a_rd_decerr;
    wire                          a_rd_urgent;
    wire                          a_rd_hiqos;
    wire [ROB_W-1:0]              a_rd_rob_idx;
    wire                          a_wr_valid;
    // The write requester index is not needed past the arbiter: B is answered by the port
    // when the write is committed to the buffer.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [REQ_W-1:0]              a_wr_req;
    /* verilator lint_on UNUSEDSIGNAL */
    wire [LADDR_W-1:0]            a_wr_laddr;
    wire [LINE_W-1:0]             a_wr_data;
    wire [LINE_BYTES-1:0]         a_wr_strb;
    wire                          a_wr_rmw;
    wire                          a_wr_hiqos;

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
    wire                          wb_idle;
    wire                          wb_poison_ev;
    wire                          drain_req_valid;
    wire [WB_W-1:0]               drain_req_line;
    wire                          drain_rsp_valid;
    wire [LINE_W-1:0]             drain_rsp_data;
    wire [LINE_BYTES-1:0]         drain_rsp_strb;
    wire [LINE_WORDS-1:0]         drain_rsp_poison;
    wire                          fill_valid;
    wire [WB_W-1:0]               fill_line;
    wire [LINE_W-1:0]             fill_data;
    wire [LINE_WORDS-1:0]         fill_uerr;
    wire                          fwd_req_valid;
    wire                          fwd_req_ready;
    wire [WB_W-1:0]               fwd_req_line;
    wire [ROB_W-1:0]              fwd_req_rob_idx;
    wire                          fwd_credit;
    wire                          fwd_valid;
    wire [ROB_W-1:0]              fwd_rob_idx;
    wire [LINE_W-1:0]             fwd_data;
    wire [LINE_WORDS-1:0]         fwd_uerr;
    wire [WB_LINES-1:0]           rdq_line_ref;

    // Read queue export.
    wire [RDQ_DEPTH-1:0]          rq_valid;
    wire [RDQ_DEPTH*BANK_W-1:0]   rq_bank;
    wire [RDQ_DEPTH*ROW_W-1:0]    rq_row;
    wire [RDQ_DEPTH*COL_W-1:0]    rq_col;
    wire [RDQ_DEPTH*ROB_W-1:0]    rq_tag;
    wire [RDQ_DEPTH-1:0]          rq_hit;
    wire [RDQ_DEPTH-1:0]          rq_urgent;
    wire [RDQ_DEPTH-1:0]          rq_hiqos;
    wire [RDQ_DEPTH*RDQ_DEPTH-1:0] rq_older;
    wire [RDQ_DEPTH-1:0]          rq_act_hit;
    wire                          rq_alloc_hit;
    wire [RDQ_W-1:0]              rdq_alloc_idx;
    wire [NUM_RANKS-1:0]          rdq_rank_pend;
    wire                          rdq_empty;
    // Write queue export.
    wire [WB_LINES-1:0]           wq_valid;
    wire [WB_LINES*BANK_W-1:0]    wq_bank;
    wire [WB_LINES*ROW_W-1:0]     wq_row;
    wire [WB_LINES*COL_W-1:0]     wq_col;
    wire [WB_LINES-1:0]           wq_hit;
    wire [WB_LINES-1:0]           wq_block;
    wire [WB_LINES-1:0]           wq_fill;
    wire [WB_LINES-1:0]           wq_fill_rd;
    wire [WB_LINES-1:0]           wq_hiqos;
    wire [WB_LINES*WB_LINES-1:0]  wq_older;
    wire [WB_LINES-1:0]           wq_act_hit;
    wire                          wq_alloc_hit;
    wire [WB_W:0]                 wrq_count;
    wire [NUM_RANKS-1:0]          wrq_rank_pend;
    wire                          wrq_empty;

    // Scheduler issue.
    wire                          rd_issue_valid;
    wire [RDQ_W-1:0]              rd_issue_idx;
    wire                          wr_issue_valid;
    wire [WB_W-1:0]               wr_issue_idx;
    wire                          wr_issue_fill;

    // Command bus.
    wire                          cmd_col_valid;
    wire                          cmd_col_write;
    wire                          cmd_col_ap;
    wire [BANK_W-1:0]             cmd_col_bank;
    wire [COL_W-1:0]              cmd_col_col;
    wire [`FL_PHASE_W-1:0]        cmd_col_phase;
    wire [TAG_W-1:0]              cmd_col_tag;
    wire                          cmd_row_valid;
    wire [`FL_ROW_TYPE_W-1:0]     cmd_row_type;
    wire [BANK_W-1:0]             cmd_row_bank;
    wire [`FL_DFI_ADDR_W-1:0]     cmd_row_addr;
    wire [`FL_PHASE_W-1:0]        cmd_row_phase;

    // Bank state and timing readiness.
    wire [NBANK-1:0]              bank_open;
    wire [NBANK*ROW_W-1:0]        bank_row;
    wire [NBANK-1:0]              bank_rd_ok;
    wire [NBANK-1:0]              bank_wr_ok;
    wire [NBANK-1:0]              bank_act_ok;
    wire [NBANK-1:0]              bank_pre_ok;
    wire [NBANK-1:0]              bank_rda_ok;
    wire                          wra_ok;
    wire [NBANK*2-1:0]            bank_rd_ph;
    wire [NBANK*2-1:0]            bank_wr_ph;
    wire [NBANK*2-1:0]            bank_act_ph;
    wire [NBANK*2-1:0]            bank_pre_ph;
    wire [NUM_RANKS-1:0]          rank_ref_ok;
    wire [NUM_RANKS-1:0]          rank_mrs_ok;
    wire [NUM_RANKS-1:0]          rank_zq_ok;
    wire [NUM_RANKS-1:0]          rank_sr_ok;
    wire [NUM_RANKS-1:0]          rank_pd_ok;

    // Maintenance.
    wire [NUM_RANKS-1:0]          ref_req;
    wire [NUM_RANKS-1:0]          ref_force;
    wire [NUM_RANKS-1:0]          zq_req;
    wire [NUM_RANKS*4-1:0]        ref_pending;
    wire [NUM_RANKS-1:0]          maint_due;
    wire [NUM_RANKS-1:0]          sre_block;
    wire [NUM_RANKS-1:0]          rank_sre_pend;
    wire                          pwr_req_valid;
    wire [`FL_ROW_TYPE_W-1:0]     pwr_req_type;
    wire [RANK_W-1:0]             pwr_req_rank;
    wire                          pwr_req_ready;
    wire [NUM_RANKS-1:0]          rank_block;
    wire [NUM_RANKS-1:0]          rank_sr;
    wire                          init_cmd_valid;
    wire [`FL_ROW_TYPE_W-1:0]     init_cmd_type;
    wire [BANK_W-1:0]             init_cmd_bank;
    wire [`FL_DFI_ADDR_W-1:0]     init_cmd_addr;
    wire                          init_cmd_ready;
    wire                          init_done;
    wire                          sched_run = init_done && !init_mrs_busy;
    wire                          init_reset_n;
    wire [NUM_RANKS-1:0]          init_cke;
    wire                          upd_block;
    wire [`FL_TABLE_W-1:0]        sched_table;
    wire                          sched_idle;

    // DFI datapath to ROB and status.
    wire                          rd_valid;
    wire [ROB_W-1:0]              rd_rob_idx;
    wire [LINE_W-1:0]             rd_data;
    wire [LINE_WORDS-1:0]         rd_uerr;
    wire                          rd_cerr;
    wire                          dp_idle;
    wire                          inj_done;
    wire                          ecc_ev_cerr;
    wire                          ecc_ev_uerr;
    wire [BANK_W-1:0]             ecc_ev_bank;
    wire [ROW_W-1:0]              ecc_ev_row;
    wire [COL_W-1:0]              ecc_ev_col;
    wire [7:0]                    ecc_ev_syndrome;
    wire                          rob_empty;

    // Events for the performance counters.
    wire                          ev_row_hit;
    wire                          ev_row_miss;
    wire                          ev_rd_data;
    wire                          ev_wr_data;
    wire                          ev_refresh;

    // Ports, power and training.
    wire [NUM_PORTS-1:0]          port_stop;
    wire [NUM_PORTS-1:0]          port_idle;
    wire [NUM_PORTS-1:0]          port_wake;
    wire [NUM_PORTS-1:0]          s_axi_req_pend;
    wire [NUM_PORTS-1:0]          port_clk_en;
    wire                          unit_clk_en;
    wire                          unit_clk;
    wire                          ctrl_sleep;
    wire                          sched_clk;
    wire                          bank_clk;
    wire                          refresh_clk;
    wire                          dfi_clk;
    wire                          init_clk;
    wire [NUM_PORTS-1:0]          port_core_clk;
    wire [NUM_RANKS*3-1:0]        pwr_state;
    wire                          train_req;
    wire                          train_done;
    wire [NUM_RANKS-1:0]          train_pass;
    wire                          scrub_busy;
    wire [NUM_PORTS-1:0]          s_qreq_n_sync;
    wire                          qreq_n_sync;
    wire [NUM_PORTS-1:0]          port_bvalid;  // BVALID/RVALID before the reset mask
    wire [NUM_PORTS-1:0]          port_rvalid;

    // ------------------------------------------------------------------ clock gates
    fl_clk_gate u_unit_cg (
        .clk_in  (core_clk),
        .en      (unit_clk_en),
        .test_en (test_en),
        .clk_out (unit_clk)
    );

    // Controller units that stop while ctrl_sleep is high (every rank in self-refresh, nothing
    // queued or in flight, in a controller quiesce or not). ctrl_sleep is a register and one
    // cycle late, so each enable adds, in their own cycle, the events from running logic that
    // the unit must not miss: arbiter grants (the scheduler's read/write mix counters), the
    // register file's pulses (ECC error injection, sequence start, timing set applied in
    // self-refresh) and the PHY's requests and the acknowledges of open handshakes (init).
    // The synchronous reset always runs the clocks. The power manager, the register file and
    // the reset and Q-channel synchronizers stay on core_clk.
    wire ctrl_run = rst || !ctrl_sleep;

    fl_clk_gate u_sched_cg (
        .clk_in  (core_clk),
        .en      (ctrl_run || a_rd_valid || a_wr_valid),
        .test_en (test_en),
        .clk_out (sched_clk)
    );

    fl_clk_gate u_bank_cg (
        .clk_in  (core_clk),
        .en      (ctrl_run),
        .test_en (test_en),
        .clk_out (bank_clk)
    );

    fl_clk_gate u_refresh_cg (
        .clk_in  (core_clk),
        .en      (ctrl_run),
        .test_en (test_en),
        .clk_out (refresh_clk)
    );

    fl_clk_gate u_dfi_cg (
        .clk_in  (core_clk),
        .en      (ctrl_run || cfg_inj_arm),
        .test_en (test_en),
        .clk_out (dfi_clk)
    );

    // Init also runs while the PHY's init-complete is low (a lost PHY is flagged at once) and
    // while a PHY or controller update handshake is open, so that it answers and closes it.
    fl_clk_gate u_init_cg (
        .clk_in  (core_clk),
        .en      (ctrl_run || cfg_apply_done || cfg_init_start || !dfi_init_complete ||
                  dfi_phyupd_req || dfi_phyupd_ack || dfi_ctrlupd_req || dfi_ctrlupd_ack),
        .test_en (test_en),
        .clk_out (init_clk)
    );

    // ------------------------------------------------------------------ AXI ports
    genvar gp;
    generate
        for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_port
            fl_rst_sync #(
                .STAGES(2)
            ) u_port_rst_sync (
                .clk      (s_axi_aclk[gp]),
                .rst_in_n (s_axi_aresetn[gp]),
                .rst      (port_rst[gp])
            );

            // The core reset on the port clock: it resets the port side of the port's FIFOs
            // (the port reset alone only holds and drains them).
            fl_rst_sync #(
                .STAGES(2)
            ) u_port_core_rst_sync (
                .clk      (s_axi_aclk[gp]),
                .rst_in_n (core_rst_n),
                .rst      (port_core_rst[gp])
            );

            fl_clk_gate u_port_cg (
                .clk_in  (core_clk),
                .en      (port_clk_en[gp]),
                .test_en (test_en),
                .clk_out (port_core_clk[gp])
            );

            fl_axi_port #(
                .AXI_DATA_W    (AXI_DATA_W),
                .AXI_ID_W      (AXI_ID_W),
                .AXI_ADDR_W    (AXI_ADDR_W),
                .LINE_BYTES    (LINE_BYTES),
                .RD_OUT        (PORT_RD_OUT),
                .WR_OUT        (PORT_WR_OUT)
            ) u_port (
                // port clock domain
                .s_axi_aclk    (s_axi_aclk[gp]),
                .s_axi_rst     (port_rst[gp]),
                .s_axi_core_rst(port_core_rst[gp]),
                .s_axi_awid    (s_axi_awid[gp*AXI_ID_W +: AXI_ID_W]),
                .s_axi_awaddr  (s_axi_awaddr[gp*AXI_ADDR_W +: AXI_ADDR_W]),
                .s_axi_awlen   (s_axi_awlen[gp*8 +: 8]),
                .s_axi_awsize  (s_axi_awsize[gp*3 +: 3]),
                .s_axi_awburst (s_axi_awburst[gp*2 +: 2]),
                .s_axi_awlock  (s_axi_awlock[gp]),
                .s_axi_awcache (s_axi_awcache[gp*4 +: 4]),
                .s_axi_awprot  (s_axi_awprot[gp*3 +: 3]),
                .s_axi_awqos   (s_axi_awqos[gp*4 +: 4]),
                .s_axi_awvalid (s_axi_awvalid[gp]),
                .s_axi_awready (s_axi_awready[gp]),
                .s_axi_wdata   (s_axi_wdata[gp*AXI_DATA_W +: AXI_DATA_W]),
                .s_axi_wstrb   (s_axi_wstrb[gp*AXI_DATA_W/8 +: AXI_DATA_W/8]),
                .s_axi_wlast   (s_axi_wlast[gp]),
                .s_axi_wvalid  (s_axi_wvalid[gp]),
                .s_axi_wready  (s_axi_wready[gp]),
                .s_axi_bid     (s_axi_bid[gp*AXI_ID_W +: AXI_ID_W]),
                .s_axi_bresp   (s_axi_bresp[gp*2 +: 2]),
                .s_axi_bvalid  (port_bvalid[gp]),
                .s_axi_bready  (s_axi_bready[gp]),
                .s_axi_arid    (s_axi_arid[gp*AXI_ID_W +: AXI_ID_W]),
                .s_axi_araddr  (s_axi_araddr[gp*AXI_ADDR_W +: AXI_ADDR_W]),
                .s_axi_arlen   (s_axi_arlen[gp*8 +: 8]),
                .s_axi_arsize  (s_axi_arsize[gp*3 +: 3]),
                .s_axi_arburst (s_axi_arburst[gp*2 +: 2]),
                .s_axi_arlock  (s_axi_arlock[gp]),
                .s_axi_arcache (s_axi_arcache[gp*4 +: 4]),
                .s_axi_arprot  (s_axi_arprot[gp*3 +: 3]),
                .s_axi_arqos   (s_axi_arqos[gp*4 +: 4]),
                .s_axi_arurgent(s_axi_arurgent[gp]),
                .s_axi_arvalid (s_axi_arvalid[gp]),
                .s_axi_arready (s_axi_arready[gp]),
                .s_axi_rid     (s_axi_rid[gp*AXI_ID_W +: AXI_ID_W]),
                .s_axi_rdata   (s_axi_rdata[gp*AXI_DATA_W +: AXI_DATA_W]),
                .s_axi_rresp   (s_axi_rresp[gp*2 +: 2]),
                .s_axi_rlast   (s_axi_rlast[gp]),
                .s_axi_rvalid  (port_rvalid[gp]),
                .s_axi_rready  (s_axi_rready[gp]),
                // core clock domain
                .clk           (port_core_clk[gp]),
                .rst           (rst),
                .cfg_map_limit (cfg_map_limit),
                .cfg_port_urgent(cfg_port_urgent[gp]),
                .cfg_urgent_qos_en(cfg_urgent_qos_en),
                .cfg_urgent_qos(cfg_urgent_qos),
                .cfg_ctrl_en   (port_accept_en),
                .rd_req_valid  (rd_req_valid[gp]),
                .rd_req_ready  (rd_req_ready[gp]),
                .rd_req_laddr  (rd_req_laddr[gp*LADDR_W +: LADDR_W]),
                .rd_req_id     (rd_req_id[gp*AXI_ID_W +: AXI_ID_W]),
                .rd_req_qos    (rd_req_qos[gp*4 +: 4]),
                .rd_req_urgent (rd_req_urgent[gp]),
                .rd_req_meta   (rd_req_meta[gp*META_W +: META_W]),
                .rd_req_decerr (rd_req_decerr[gp]),
                .wr_req_valid  (wr_req_valid[gp]),
                .wr_req_ready  (wr_req_ready[gp]),
                .wr_req_laddr  (wr_req_laddr[gp*LADDR_W +: LADDR_W]),
                .wr_req_qos    (wr_req_qos[gp*4 +: 4]),
                .wr_req_data   (wr_req_data[gp*LINE_W +: LINE_W]),
                .wr_req_strb   (wr_req_strb[gp*LINE_BYTES +: LINE_BYTES]),
                .wr_req_rmw    (wr_req_rmw[gp]),
                .rsp_valid     (rsp_valid[gp]),
                .rsp_ready     (rsp_ready[gp]),
                .rsp_data      (rsp_data),
                .rsp_id        (rsp_id),
                .rsp_meta      (rsp_meta),
                .rsp_uerr      (rsp_uerr),
                .rsp_decerr    (rsp_decerr),
                .rsp_line_done (rsp_line_done[gp]),
                .port_stop     (port_stop[gp]),
                .port_idle     (port_idle[gp]),
                .s_axi_req_pend(s_axi_req_pend[gp])
            );

            // AMBA AXI4, A3.1.2: a slave drives BVALID and RVALID low during reset, from the
            // edge at which ARESETn falls. The port's own reset arrives through its
            // synchronizer two port cycles later, so the outputs are also masked by the pin
            // itself (a static reset net; no timing path of the port logic goes through it).
            assign s_axi_bvalid[gp] = port_bvalid[gp] & s_axi_aresetn[gp];
            assign s_axi_rvalid[gp] = port_rvalid[gp] & s_axi_aresetn[gp];

            // The port's core side may be clock gated: its wake request is synchronized on
            // the free-running core clock.
            fl_sync_bit #(
                .WIDTH  (1),
                .STAGES (2)
            ) u_wake_sync (
                .clk    (core_clk),
                .rst    (rst),
                .d      (s_axi_req_pend[gp]),
                .q      (port_wake[gp])
            );

            // Not reset: the chain follows QREQn through the reset (the core reset synchronizer
            // holds rst for its two stages after core_rst_n rises), so the Q-channel leaves
            // reset in STOPPED or EXIT by the level of QREQn at the reset exit.
            fl_sync_bit #(
                .WIDTH      (1),
                .STAGES     (2),
                .RESET_VALUE(1'b1)
            ) u_qreq_sync (
                .clk    (core_clk),
                .rst    (1'b0),
                .d      (s_qreq_n[gp]),
                .q      (s_qreq_n_sync[gp])
            );
        end
    endgenerate

    // Not reset, like the port channels' synchronizers above.
    fl_sync_bit #(
        .WIDTH      (1),
        .STAGES     (2),
        .RESET_VALUE(1'b1)
    ) u_ctrl_qreq_sync (
        .clk    (core_clk),
        .rst    (1'b0),
        .d      (qreq_n),
        .q      (qreq_n_sync)
    );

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
    wire [NREQ-1:0]               rd_urgent_bud;
    wire [NREQ-1:0]               adm_rd_valid;
    wire [NREQ-1:0]               adm_rd_urgent;
    wire [NREQ-1:0]               reg_rd_valid;
    wire [NREQ-1:0]               reg_rd_wait;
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
        .rd_req_wait    (reg_rd_wait),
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

    // ------------------------------------------------------------------ scheduler
    fl_sched #(
        .RDQ_DEPTH      (RDQ_DEPTH),
        .WRQ_DEPTH      (WB_LINES),
        .BANK_W         (BANK_W),
        .NBANK          (NBANK),
        .BG_W           (BG_W),
        .BA_W           (BA_W),
        .ROW_W          (ROW_W),
        .COL_W          (COL_W),
        .ROB_W          (ROB_W),
        .TAG_W          (TAG_W),
        .NUM_RANKS      (NUM_RANKS)
    ) u_sched (
        .clk            (sched_clk),
        .rst            (rst),
        .cfg_sched_mode (cfg_sched_mode),
        .cfg_wr_hi_wm   (cfg_wr_hi_wm),
        .cfg_wr_lo_wm   (cfg_wr_lo_wm),
        .cfg_sched_age_limit(cfg_sched_age_limit),
        .cfg_ap_en      (cfg_ap_en),
        .cfg_hist_period(cfg_hist_period),
        .cfg_hist_hi_ratio(cfg_hist_hi_ratio),
        .cfg_hist_lo_ratio(cfg_hist_lo_ratio),
        .cfg_timing     (cfg_timing),
        .rq_valid       (rq_valid),
        .rq_bank        (rq_bank),
        .rq_row         (rq_row),
        .rq_col         (rq_col),
        .rq_tag         (rq_tag),
        .rq_hit         (rq_hit),
        .rq_urgent      (rq_urgent),
        .rq_hiqos       (rq_hiqos),
        .rq_older       (rq_older),
        .rq_act_hit     (rq_act_hit),
        .rq_alloc_hit   (rq_alloc_hit),
        .rq_alloc_bank  (rco_user[RC_USER_W-1 -: BANK_W]),
        .wq_valid       (wq_valid),
        .wq_bank        (wq_bank),
        .wq_row         (wq_row),
        .wq_col         (wq_col),
        .wq_hit         (wq_hit),
        .wq_block       (wq_block),
        .wq_fill        (wq_fill),
        .wq_fill_rd     (wq_fill_rd),
        .wq_hiqos       (wq_hiqos),
        .wq_older       (wq_older),
        .wq_act_hit     (wq_act_hit),
        .wq_alloc_hit   (wq_alloc_hit),
        .wq_alloc_bank  (wao_user[WI_USER_W-1 -: BANK_W]),
        .wrq_count      (wrq_count),
        .a_rd_valid     (a_rd_valid),
        .a_wr_valid     (a_wr_valid),
        .bank_open      (bank_open),
        .bank_rd_ok     (bank_rd_ok),
        .bank_wr_ok     (bank_wr_ok),
        .bank_act_ok    (bank_act_ok),
        .bank_pre_ok    (bank_pre_ok),
        .bank_rda_ok    (bank_rda_ok),
        .wra_ok         (wra_ok),
        .bank_rd_ph     (bank_rd_ph),
        .bank_wr_ph     (bank_wr_ph),
        .bank_act_ph    (bank_act_ph),
        .bank_pre_ph    (bank_pre_ph),
        .rank_ref_ok    (rank_ref_ok),
        .rank_mrs_ok    (rank_mrs_ok),
        .rank_zq_ok     (rank_zq_ok),
        .rank_sr_ok     (rank_sr_ok),
        .rank_pd_ok     (rank_pd_ok),
        .ref_req        (ref_req),
        .ref_force      (ref_force),
        .zq_req         (zq_req),
        .pwr_req_valid  (pwr_req_valid),
        .pwr_req_type   (pwr_req_type),
        .pwr_req_rank   (pwr_req_rank),
        .pwr_req_ready  (pwr_req_ready),
        .rank_block     (rank_block),
        .upd_block      (upd_block),
        .init_cmd_valid (init_cmd_valid),
        .init_cmd_type  (init_cmd_type),
        .init_cmd_bank  (init_cmd_bank),
        .init_cmd_addr  (init_cmd_addr),
        .init_cmd_ready (init_cmd_ready),
        .init_done      (sched_run),
        .rd_issue_valid (rd_issue_valid),
        .rd_issue_idx   (rd_issue_idx),
        .wr_issue_valid (wr_issue_valid),
        .wr_issue_idx   (wr_issue_idx),
        .wr_issue_fill  (wr_issue_fill),
        .cmd_col_valid  (cmd_col_valid),
        .cmd_col_write  (cmd_col_write),
        .cmd_col_ap     (cmd_col_ap),
        .cmd_col_bank   (cmd_col_bank),
        .cmd_col_col    (cmd_col_col),
        .cmd_col_phase  (cmd_col_phase),
        .cmd_col_tag    (cmd_col_tag),
        .cmd_row_valid  (cmd_row_valid),
        .cmd_row_type   (cmd_row_type),
        .cmd_row_bank   (cmd_row_bank),
        .cmd_row_addr   (cmd_row_addr),
        .cmd_row_phase  (cmd_row_phase),
        .sched_table    (sched_table),
        .sched_idle     (sched_idle),
        .ev_row_hit     (ev_row_hit),
        .ev_row_miss    (ev_row_miss)
    );

    // ------------------------------------------------------------------ bank machines, timing
    fl_bank #(
        .NBANK          (NBANK),
        .BANK_W         (BANK_W),
        .NUM_RANKS      (NUM_RANKS),
        .BG_W           (BG_W),
        .BA_W           (BA_W),
        .ROW_W          (ROW_W)
    ) u_bank (
        .clk            (bank_clk),
        .rst            (rst),
        .cfg_timing     (cfg_timing),
        .cfg_fgr_mode   (cfg_fgr_mode),
        .cmd_col_valid  (cmd_col_valid),
        .cmd_col_write  (cmd_col_write),
        .cmd_col_ap     (cmd_col_ap),
        .cmd_col_bank   (cmd_col_bank),
        .cmd_col_phase  (cmd_col_phase),
        .cmd_row_valid  (cmd_row_valid),
        .cmd_row_type   (cmd_row_type),
        .cmd_row_bank   (cmd_row_bank),
        .cmd_row_addr   (cmd_row_addr),
        .cmd_row_phase  (cmd_row_phase),
        .bank_open      (bank_open),
        .bank_row       (bank_row),
        .bank_rd_ok     (bank_rd_ok),
        .bank_wr_ok     (bank_wr_ok),
        .bank_act_ok    (bank_act_ok),
        .bank_pre_ok    (bank_pre_ok),
        .bank_rda_ok    (bank_rda_ok),
        .wra_ok         (wra_ok),
        .bank_rd_ph     (bank_rd_ph),
        .bank_wr_ph     (bank_wr_ph),
        .bank_act_ph    (bank_act_ph),
        .bank_pre_ph    (bank_pre_ph),
        .rank_ref_ok    (rank_ref_ok),
        .rank_mrs_ok    (rank_mrs_ok),
        .rank_zq_ok     (rank_zq_ok),
        .rank_sr_ok     (rank_sr_ok),
        .rank_pd_ok     (rank_pd_ok)
    );

    // ------------------------------------------------------------------ refresh and ZQ
    fl_refresh #(
        .NUM_RANKS(NUM_RANKS),
        .RDQ_DEPTH(RDQ_DEPTH),
        .WRQ_DEPTH(WB_LINES),
        .BANK_W   (BANK_W)
    ) u_refresh (
        .clk            (refresh_clk),
        .rst            (rst),
        .cfg_timing     (cfg_timing),
        .cfg_ref_en     (cfg_ref_en),
        .cfg_ref_postpone_max(cfg_ref_postpone_max),
        .cfg_fgr_mode   (cfg_fgr_mode),
        .cfg_zq_en      (cfg_zq_en),
        .cfg_zq_interval(cfg_zq_interval),
        .init_done      (init_done),
        .rank_sr        (rank_sr),
        .rank_pend      (rdq_rank_pend | wrq_rank_pend),
        .timer_restart  (freq_ref_restart),
        .rank_sre_pend  (rank_sre_pend),
        .rq_hit         (rq_hit),
        .rq_bank        (rq_bank),
        .wq_hit         (wq_hit),
        .wq_bank        (wq_bank),
        .cmd_row_valid  (cmd_row_valid),
        .cmd_row_type   (cmd_row_type),
        .cmd_row_rank   (cmd_row_bank[BANK_W-1]),
        .ref_req        (ref_req),
        .ref_force      (ref_force),
        .zq_req         (zq_req),
        .maint_due      (maint_due),
        .sre_block      (sre_block),
        .ref_pending    (ref_pending),
        .ev_refresh     (ev_refresh)
    );

    // ------------------------------------------------------------------ DFI datapath
    fl_dfi #(
        .DQ_W           (DQ_W),
        .ECC_W          (ECC_W),
        .NUM_RANKS      (NUM_RANKS),
        .BANK_W         (BANK_W),
        .BG_W           (BG_W),
        .BA_W           (BA_W),
        .ROW_W          (ROW_W),
        .COL_W          (COL_W),
        .ROB_W          (ROB_W),
        .WB_W           (WB_W),
        .TAG_W          (TAG_W),
        .ROB_DEPTH      (ROB_DEPTH)
    ) u_dfi (
        .clk            (dfi_clk),
        .rst            (rst),
        .cfg_timing     (cfg_timing),
        .cfg_odt_wr_map (cfg_odt_wr_map),
        .cfg_odt_rd_map (cfg_odt_rd_map),
        .cfg_ecc_en     (cfg_ecc_en),
        .cfg_inj_arm    (cfg_inj_arm),
        .cfg_inj_data_mask(cfg_inj_data_mask),
        .cfg_inj_ecc_mask(cfg_inj_ecc_mask),
        .inj_done       (inj_done),
        .init_done      (init_done),
        .init_reset_n   (init_reset_n),
        .init_cke       (init_cke),
        .cmd_col_valid  (cmd_col_valid),
        .cmd_col_write  (cmd_col_write),
        .cmd_col_ap     (cmd_col_ap),
        .cmd_col_bank   (cmd_col_bank),
        .cmd_col_col    (cmd_col_col),
        .cmd_col_phase  (cmd_col_phase),
        .cmd_col_tag    (cmd_col_tag),
        .cmd_row_valid  (cmd_row_valid),
        .cmd_row_type   (cmd_row_type),
        .cmd_row_bank   (cmd_row_bank),
        .cmd_row_addr   (cmd_row_addr),
        .cmd_row_phase  (cmd_row_phase),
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
        .rd_valid       (rd_valid),
        .rd_rob_idx     (rd_rob_idx),
        .rd_data        (rd_data),
        .rd_uerr        (rd_uerr),
        .rd_cerr        (rd_cerr),
        .ecc_ev_cerr    (ecc_ev_cerr),
        .ecc_ev_uerr    (ecc_ev_uerr),
        .ecc_ev_bank    (ecc_ev_bank),
        .ecc_ev_row     (ecc_ev_row),
        .ecc_ev_col     (ecc_ev_col),
        .ecc_ev_syndrome(ecc_ev_syndrome),
        .ev_rd_data     (ev_rd_data),
        .ev_wr_data     (ev_wr_data),
        .dp_idle        (dp_idle),
        .dfi_address    ({dfi_address_p3, dfi_address_p2, dfi_address_p1, dfi_address_p0}),
        .dfi_bank       ({dfi_bank_p3, dfi_bank_p2, dfi_bank_p1, dfi_bank_p0}),
        .dfi_bg         ({dfi_bg_p3, dfi_bg_p2, dfi_bg_p1, dfi_bg_p0}),
        .dfi_act_n      ({dfi_act_n_p3, dfi_act_n_p2, dfi_act_n_p1, dfi_act_n_p0}),
        .dfi_cs_n       ({dfi_cs_n_p3, dfi_cs_n_p2, dfi_cs_n_p1, dfi_cs_n_p0}),
        .dfi_cke        ({dfi_cke_p3, dfi_cke_p2, dfi_cke_p1, dfi_cke_p0}),
        .dfi_odt        ({dfi_odt_p3, dfi_odt_p2, dfi_odt_p1, dfi_odt_p0}),
        .dfi_reset_n    ({dfi_reset_n_p3, dfi_reset_n_p2, dfi_reset_n_p1, dfi_reset_n_p0}),
        .dfi_wrdata_en  ({dfi_wrdata_en_p3, dfi_wrdata_en_p2, dfi_wrdata_en_p1,
                          dfi_wrdata_en_p0}),
        .dfi_wrdata     ({dfi_wrdata_p3, dfi_wrdata_p2, dfi_wrdata_p1, dfi_wrdata_p0}),
        .dfi_wrdata_mask({dfi_wrdata_mask_p3, dfi_wrdata_mask_p2, dfi_wrdata_mask_p1,
                          dfi_wrdata_mask_p0}),
        .dfi_rddata_en  ({dfi_rddata_en_p3, dfi_rddata_en_p2, dfi_rddata_en_p1,
                          dfi_rddata_en_p0}),
        .dfi_rddata     ({dfi_rddata_p3, dfi_rddata_p2, dfi_rddata_p1, dfi_rddata_p0}),
        .dfi_rddata_valid({dfi_rddata_valid_p3, dfi_rddata_valid_p2, dfi_rddata_valid_p1,
                           dfi_rddata_valid_p0})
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

    // ------------------------------------------------------------------ init and training
    fl_init #(
        .NUM_RANKS      (NUM_RANKS),
        .BANK_W         (BANK_W)
    ) u_init (
        .clk            (init_clk),
        .rst            (rst),
        .cfg_timing     (cfg_timing),
        .cfg_init_seq   (cfg_init_seq),
        .cfg_init_len   (cfg_init_len),
        .cfg_init_start (cfg_init_start),
        .cfg_train_en   (cfg_train_en),
        .cfg_apply_seq  (cfg_apply_seq),
        .cfg_apply_len  (cfg_apply_len),
        .apply_done     (cfg_apply_done),
        .apply_zqcl     (freq_list),
        .freq_phy       (freq_phy_busy),
        .apply_owed     (init_list_owed),
        .rank_sr        (rank_sr),
        .cfg_ctrlupd_interval(cfg_ctrlupd_interval),
        .cfg_ctrlupd_max(cfg_ctrlupd_max),
        .cfg_ctrlupd_timeout(cfg_ctrlupd_timeout),
        .init_cmd_valid (init_cmd_valid),
        .init_cmd_type  (init_cmd_type),
        .init_cmd_bank  (init_cmd_bank),
        .init_cmd_addr  (init_cmd_addr),
        .init_cmd_ready (init_cmd_ready),
        .init_done      (init_done),
        .init_ready     (init_ready),
        .init_mrs_busy  (init_mrs_busy),
        .init_seq_err   (init_seq_err),
        .init_phy_lost  (init_phy_lost),
        .ctrlupd_err    (ctrlupd_err),
        .init_reset_n   (init_reset_n),
        .init_cke       (init_cke),
        .train_req      (train_req),
        .train_done     (train_done),
        .sched_idle     (sched_idle),
        .dp_idle        (dp_idle),
        .upd_block      (upd_block),
        .dfi_init_start (init_dfi_start),
        .dfi_init_complete(dfi_init_complete),
        .dfi_ctrlupd_req(dfi_ctrlupd_req),
        .dfi_ctrlupd_ack(dfi_ctrlupd_ack),
        .dfi_phyupd_req (dfi_phyupd_req),
        .dfi_phyupd_type(dfi_phyupd_type),
        .dfi_phyupd_ack (dfi_phyupd_ack)
    );

    // ------------------------------------------------------------------ power manager
    fl_power #(
        .NUM_PORTS      (NUM_PORTS),
        .NUM_RANKS      (NUM_RANKS)
    ) u_power (
        .clk            (core_clk),
        .rst            (rst),
        .test_en        (test_en),
        .cfg_timing     (cfg_timing),
        .cfg_pd_en      (cfg_pd_en),
        .cfg_pd_idle    (cfg_pd_idle),
        .cfg_sr_en      (cfg_sr_en),
        .cfg_sr_idle    (cfg_sr_idle),
        .cfg_q_timeout  (cfg_q_timeout),
        .cfg_cg_en      (cfg_cg_en),
        .cfg_sw_sr_req  (cfg_sw_sr_req),
        .cfg_lp_wakeup  (cfg_lp_wakeup),
        .init_done      (init_done),
        .hold_awake     (init_mrs_busy),
        .s_qreq_n       (s_qreq_n_sync),
        .s_qaccept_n    (s_qaccept_n),
        .s_qdeny        (s_qdeny),
        .s_qactive      (s_qactive),
        .qreq_n         (qreq_n_sync),
        .qaccept_n      (qaccept_n),
        .qdeny          (qdeny),
        .qactive        (qactive),
        .port_stop      (port_stop),
        .port_idle      (port_idle),
        .port_wake      (port_wake),
        .port_clk_en    (port_clk_en),
        .unit_clk_en    (unit_clk_en),
        .ctrl_sleep     (ctrl_sleep),
        .rank_pend      (rdq_rank_pend | wrq_rank_pend),
        .maint_due      (maint_due),
        .sre_block      (sre_block),
        .rdq_empty      (rdq_empty),
        .wrq_empty      (wrq_empty),
        .wb_idle        (wb_idle),
        .rob_empty      (rob_empty),
        .sched_idle     (sched_idle),
        .dp_idle        (dp_idle),
        .scrub_busy     (scrub_busy),
        .pwr_req_valid  (pwr_req_valid),
        .pwr_req_type   (pwr_req_type),
        .pwr_req_rank   (pwr_req_rank),
        .pwr_req_ready  (pwr_req_ready),
        .rank_block     (rank_block),
        .rank_sr        (rank_sr),
        .rank_sre_pend  (rank_sre_pend),
        .pwr_state      (pwr_state),
        .dfi_lp_ctrl_req(dfi_lp_ctrl_req),
        .dfi_lp_data_req(dfi_lp_data_req),
        .dfi_lp_wakeup  (dfi_lp_wakeup),
        .dfi_lp_ack     (dfi_lp_ack),
        .dfi_dram_clk_disable(dfi_dram_clk_disable),
        .cfg_freq_req   (cfg_freq_req),
        .cfg_freq_target(cfg_freq_target),
        .cfg_freq0      (cfg_freq0),
        .cfg_freq1      (cfg_freq1),
        .cfg_freq_timeout(cfg_freq_timeout),
        .freq_set_bad   (freq_set_bad),
        .init_list_owed (init_list_owed),
        .freq_busy      (freq_busy),
        .freq_active    (freq_active),
        .freq_sel       (freq_sel),
        .freq_list      (freq_list),
        .freq_load      (freq_load),
        .ev_freq_done   (ev_freq_done),
        .ev_freq_refused(ev_freq_refused),
        .ev_freq_timeout(ev_freq_timeout),
        .freq_ref_restart(freq_ref_restart),
        .freq_phy_busy  (freq_phy_busy),
        .freq_init_start(freq_init_start),
        .dfi_init_complete(dfi_init_complete),
        .dfi_frequency  (dfi_frequency)
    );

    // ------------------------------------------------------------------ register file
    assign map_idle = (&port_idle) && rdq_empty && wrq_empty && wb_idle && rob_empty &&
        !scrub_busy && sched_idle && dp_idle;

    fl_regs #(
        .NUM_PORTS      (NUM_PORTS),
        .NREQ           (NREQ),
        .NUM_RANKS      (NUM_RANKS),
        .LADDR_W        (LADDR_W),
        .MAP_W          (MAP_W),
        .RANK_BITS      (RANK_BITS),
        .BG_W           (BG_W),
        .BA_W           (BA_W),
        .ROW_W          (ROW_W),
        .COL_W          (COL_W),
        .BANK_W         (BANK_W),
        .DQ_W           (DQ_W),
        .DEVICE_X16     (DEVICE_X16),
        .RDQ_DEPTH      (RDQ_DEPTH),
        .WB_LINES       (WB_LINES),
        .ROB_DEPTH      (ROB_DEPTH),
        .POS_W          (POS_W),
        .PW_W           (PW_W),
        .LINE_BYTES     (LINE_BYTES)
    ) u_regs (
        .clk            (core_clk),
        .rst            (rst),
        .test_en        (test_en),
        .apb_pclk       (apb_pclk),
        .apb_rst        (apb_rst),
        .s_apb_psel     (s_apb_psel),
        .s_apb_penable  (s_apb_penable),
        .s_apb_pwrite   (s_apb_pwrite),
        .s_apb_paddr    (s_apb_paddr),
        .s_apb_pwdata   (s_apb_pwdata),
        .s_apb_pstrb    (s_apb_pstrb),
        .s_apb_pprot    (s_apb_pprot),
        .s_apb_prdata   (s_apb_prdata),
        .s_apb_pready   (s_apb_pready),
        .s_apb_pslverr  (s_apb_pslverr),
        .irq            (irq),
        .cfg_timing     (cfg_timing),
        .cfg_map_limit  (cfg_map_limit),
        .cfg_map_rank_pos(cfg_map_rank_pos),
        .cfg_map_bg_pos (cfg_map_bg_pos),
        .cfg_map_ba_pos (cfg_map_ba_pos),
        .cfg_map_row_pos(cfg_map_row_pos),
        .cfg_map_col_pos(cfg_map_col_pos),
        .cfg_map_bg_xor_en(cfg_map_bg_xor_en),
        .cfg_map_bg_xor_pos(cfg_map_bg_xor_pos),
        .cfg_map_row_w  (cfg_map_row_w),
        .cfg_map_col_w  (cfg_map_col_w),
        .cfg_arb_weight (cfg_arb_weight),
        .cfg_arb_qos_en (cfg_arb_qos_en),
        .cfg_arb_age_limit(cfg_arb_age_limit),
        .cfg_port_urgent(cfg_port_urgent),
        .cfg_urgent_qos_en(cfg_urgent_qos_en),
        .cfg_urgent_qos (cfg_urgent_qos),
        .cfg_sched_mode (cfg_sched_mode),
        .cfg_wr_hi_wm   (cfg_wr_hi_wm),
        .cfg_wr_lo_wm   (cfg_wr_lo_wm),
        .cfg_sched_age_limit(cfg_sched_age_limit),
        .cfg_sched_qos_en(cfg_sched_qos_en),
        .cfg_sched_qos_level(cfg_sched_qos_level),
        .cfg_ap_en      (cfg_ap_en),
        .cfg_hist_period(cfg_hist_period),
        .cfg_hist_hi_ratio(cfg_hist_hi_ratio),
        .cfg_hist_lo_ratio(cfg_hist_lo_ratio),
        .cfg_ref_en     (cfg_ref_en),
        .cfg_ref_postpone_max(cfg_ref_postpone_max),
        .cfg_fgr_mode   (cfg_fgr_mode),
        .cfg_zq_en      (cfg_zq_en),
        .cfg_zq_interval(cfg_zq_interval),
        .cfg_ecc_en     (cfg_ecc_en),
        .cfg_inj_arm    (cfg_inj_arm),
        .cfg_inj_data_mask(cfg_inj_data_mask),
        .cfg_inj_ecc_mask(cfg_inj_ecc_mask),
        .cfg_scrub_en   (cfg_scrub_en),
        .cfg_scrub_interval(cfg_scrub_interval),
        .cfg_pd_en      (cfg_pd_en),
        .cfg_pd_idle    (cfg_pd_idle),
        .cfg_sr_en      (cfg_sr_en),
        .cfg_sr_idle    (cfg_sr_idle),
        .cfg_q_timeout  (cfg_q_timeout),
        .cfg_cg_en      (cfg_cg_en),
        .cfg_sw_sr_req  (cfg_sw_sr_req),
        .cfg_lp_wakeup  (cfg_lp_wakeup),
        .cfg_ctrlupd_interval(cfg_ctrlupd_interval),
        .cfg_ctrlupd_max(cfg_ctrlupd_max),
        .cfg_ctrlupd_timeout(cfg_ctrlupd_timeout),
        .cfg_odt_wr_map (cfg_odt_wr_map),
        .cfg_odt_rd_map (cfg_odt_rd_map),
        .cfg_rob_cap    (cfg_rob_cap),
        .cfg_urgent_rob_rsv(cfg_urgent_rob_rsv),
        .cfg_urgent_rdq_rsv(cfg_urgent_rdq_rsv),
        .cfg_bw_rd      (cfg_bw_rd),
        .cfg_bw_wr      (cfg_bw_wr),
        .cfg_urgent_grants(cfg_urgent_grants),
        .cfg_urgent_window(cfg_urgent_window),
        .cfg_init_seq   (cfg_init_seq),
        .cfg_init_len   (cfg_init_len),
        .cfg_apply_seq  (cfg_apply_seq),
        .cfg_apply_len  (cfg_apply_len),
        .cfg_apply_done (cfg_apply_done),
        .cfg_init_start (cfg_init_start),
        .cfg_train_en   (cfg_train_en),
        .cfg_ctrl_en    (cfg_ctrl_en),
        .cfg_freq_req   (cfg_freq_req),
        .cfg_freq_target(cfg_freq_target),
        .cfg_freq0      (cfg_freq0),
        .cfg_freq1      (cfg_freq1),
        .cfg_freq_timeout(cfg_freq_timeout),
        .freq_set_bad   (freq_set_bad),
        .freq_busy      (freq_busy),
        .freq_active    (freq_active),
        .freq_sel       (freq_sel),
        .freq_list      (freq_list),
        .freq_load      (freq_load),
        .ev_freq_done   (ev_freq_done),
        .ev_freq_refused(ev_freq_refused),
        .ev_freq_timeout(ev_freq_timeout),
        .init_done      (init_done),
        .init_ready     (init_ready),
        .map_idle       (map_idle),
        .init_mrs_busy  (init_mrs_busy),
        .init_seq_err   (init_seq_err),
        .init_phy_lost  (init_phy_lost),
        .ctrlupd_err    (ctrlupd_err),
        .train_done     (train_done),
        .train_pass     (train_pass),
        .inj_done       (inj_done),
        .ecc_ev_cerr    (ecc_ev_cerr),
        .ecc_ev_uerr    (ecc_ev_uerr),
        .ecc_ev_bank    (ecc_ev_bank),
        .ecc_ev_row     (ecc_ev_row),
        .ecc_ev_col     (ecc_ev_col),
        .ecc_ev_syndrome(ecc_ev_syndrome),
        .wb_poison_ev   (wb_poison_ev),
        .ev_row_hit     (ev_row_hit),
        .ev_row_miss    (ev_row_miss),
        .ev_rd_data     (ev_rd_data),
        .ev_wr_data     (ev_wr_data),
        .ev_refresh     (ev_refresh),
        .ref_pending    (ref_pending),
        .sched_table    (sched_table),
        .pwr_state      (pwr_state),
        .rank_sr        (rank_sr),
        .bw_ev_rd_grant (bw_ev_rd_grant),
        .bw_ev_wr_grant (bw_ev_wr_grant),
        .bw_ev_rd_held  (bw_ev_rd_held),
        .bw_ev_wr_held  (bw_ev_wr_held)
    );

endmodule
