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
// Structure: one fl_ddrc_port per port, the requester side fl_ddrc_req, the queue side
// fl_ddrc_queue, the command and DFI side fl_ddrc_cmd; the register file, the power manager,
// the core and APB reset synchronizers and the unit clock gate here (doc/architecture.rst).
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
    localparam integer ROB_W = $clog2(ROB_DEPTH);
    localparam integer WB_W = $clog2(WB_LINES);
    localparam integer RDQ_W = $clog2(RDQ_DEPTH);
    localparam integer TAG_W = 1 + ((ROB_W > WB_W) ? ROB_W : WB_W);
    localparam integer META_W = `FL_META_W;
    localparam integer TM_W = `FL_TM_W;
    localparam integer POS_W = 5;
    localparam integer PW_W = 4;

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
    // before init_done (sched_run low in fl_ddrc_cmd).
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

    // ------------------------------------------------------------------ subsystem buses
    // Port requests and ROB responses, flattened over the NUM_PORTS ports (the scrubber,
    // requester NUM_PORTS, is inside fl_ddrc_req); response payload shared.
    wire [NUM_PORTS-1:0]          rd_req_valid;
    wire [NUM_PORTS-1:0]          rd_req_ready;
    wire [NUM_PORTS*LADDR_W-1:0]  rd_req_laddr;
    wire [NUM_PORTS*AXI_ID_W-1:0] rd_req_id;
    wire [NUM_PORTS*4-1:0]        rd_req_qos;
    wire [NUM_PORTS-1:0]          rd_req_urgent;
    wire [NUM_PORTS*META_W-1:0]   rd_req_meta;
    wire [NUM_PORTS-1:0]          rd_req_decerr;
    wire [NUM_PORTS-1:0]          wr_req_valid;
    wire [NUM_PORTS-1:0]          wr_req_ready;
    wire [NUM_PORTS*LADDR_W-1:0]  wr_req_laddr;
    wire [NUM_PORTS*4-1:0]        wr_req_qos;
    wire [NUM_PORTS*LINE_W-1:0]   wr_req_data;
    wire [NUM_PORTS*LINE_BYTES-1:0] wr_req_strb;
    wire [NUM_PORTS-1:0]          wr_req_rmw;
    wire [NUM_PORTS-1:0]          rsp_valid;
    wire [NUM_PORTS-1:0]          rsp_ready;
    wire [LINE_W-1:0]             rsp_data;
    wire [AXI_ID_W-1:0]           rsp_id;
    wire [META_W-1:0]             rsp_meta;
    wire [LINE_WORDS-1:0]         rsp_uerr;
    wire                          rsp_decerr;
    wire [NUM_PORTS-1:0]          rsp_line_done;

    // Grants (fl_ddrc_req to fl_ddrc_queue and the scheduler), credits and forwards.
    wire                          a_rd_valid;
    wire [LADDR_W-1:0]            a_rd_laddr;
    wire                          a_rd_decerr;
    wire                          a_rd_urgent;
    wire                          a_rd_hiqos;
    wire [ROB_W-1:0]              a_rd_rob_idx;
    wire                          a_wr_valid;
    wire [LADDR_W-1:0]            a_wr_laddr;
    wire [LINE_W-1:0]             a_wr_data;
    wire [LINE_BYTES-1:0]         a_wr_strb;
    wire                          a_wr_rmw;
    wire                          a_wr_hiqos;
    wire                          rdq_credit;
    wire                          wb_credit;
    wire                          fwd_req_valid;
    wire                          fwd_req_ready;
    wire                          fwd_valid;
    wire [ROB_W-1:0]              fwd_rob_idx;
    wire [LINE_W-1:0]             fwd_data;
    wire [LINE_WORDS-1:0]         fwd_uerr;
    wire                          fwd_credit;

    // Queue export (fl_ddrc_queue to the scheduler and refresh).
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
    wire [BANK_W-1:0]             rq_alloc_bank;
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
    wire [BANK_W-1:0]             wq_alloc_bank;
    wire [WB_W:0]                 wrq_count;
    wire [NUM_RANKS-1:0]          rank_pend;

    // Command side to the queues: command bus, bank state, issue strobes, drain, fill and
    // the read return to the ROB.
    wire                          cmd_col_valid;
    wire                          cmd_col_ap;
    wire [BANK_W-1:0]             cmd_col_bank;
    wire                          cmd_row_valid;
    wire [`FL_ROW_TYPE_W-1:0]     cmd_row_type;
    wire [BANK_W-1:0]             cmd_row_bank;
    wire [`FL_DFI_ADDR_W-1:0]     cmd_row_addr;
    wire [NBANK-1:0]              bank_open;
    wire [NBANK*ROW_W-1:0]        bank_row;
    wire                          rd_issue_valid;
    wire [RDQ_W-1:0]              rd_issue_idx;
    wire                          wr_issue_valid;
    wire [WB_W-1:0]               wr_issue_idx;
    wire                          wr_issue_fill;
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
    wire                          rd_valid;
    wire [ROB_W-1:0]              rd_rob_idx;
    wire [LINE_W-1:0]             rd_data;
    wire [LINE_WORDS-1:0]         rd_uerr;
    wire                          rd_cerr;

    // Power manager, register file and status.
    wire [NUM_RANKS-1:0]          maint_due;
    wire [NUM_RANKS-1:0]          sre_block;
    wire [NUM_RANKS-1:0]          rank_sre_pend;
    wire                          pwr_req_valid;
    wire [`FL_ROW_TYPE_W-1:0]     pwr_req_type;
    wire [RANK_W-1:0]             pwr_req_rank;
    wire                          pwr_req_ready;
    wire [NUM_RANKS-1:0]          rank_block;
    wire [NUM_RANKS-1:0]          rank_sr;
    wire                          init_done;
    wire [`FL_TABLE_W-1:0]        sched_table;
    wire                          sched_idle;
    wire                          dp_idle;
    wire                          inj_done;
    wire                          ecc_ev_cerr;
    wire                          ecc_ev_uerr;
    wire [BANK_W-1:0]             ecc_ev_bank;
    wire [ROW_W-1:0]              ecc_ev_row;
    wire [COL_W-1:0]              ecc_ev_col;
    wire [7:0]                    ecc_ev_syndrome;
    wire [NUM_RANKS*4-1:0]        ref_pending;
    wire                          rob_empty;
    wire                          rdq_empty;
    wire                          wrq_empty;
    wire                          wb_idle;
    wire                          wb_poison_ev;
    wire                          ev_row_hit;
    wire                          ev_row_miss;
    wire                          ev_rd_data;
    wire                          ev_wr_data;
    wire                          ev_refresh;

    // Ports, power and training.
    wire [NUM_PORTS-1:0]          port_stop;
    wire [NUM_PORTS-1:0]          port_idle;
    wire [NUM_PORTS-1:0]          port_wake;
    wire [NUM_PORTS-1:0]          port_clk_en;
    wire                          unit_clk_en;
    wire                          unit_clk;
    wire                          ctrl_sleep;
    wire                          maint_hold;
    wire [NUM_RANKS*3-1:0]        pwr_state;
    wire                          train_req;
    wire                          train_done;
    wire [NUM_RANKS-1:0]          train_pass;
    wire                          scrub_busy;
    wire [NUM_PORTS-1:0]          s_qreq_n_sync;
    wire                          qreq_n_sync;

    // ------------------------------------------------------------------ controller clock gate
    // The requester and queue side runs on unit_clk; the command side gates core_clk per
    // unit (fl_ddrc_cmd). The power manager, the register file and the reset and Q-channel
    // synchronizers stay on core_clk.
    fl_clk_gate u_unit_cg (
        .clk_in  (core_clk),
        .en      (unit_clk_en),
        .test_en (test_en),
        .clk_out (unit_clk)
    );

    // ------------------------------------------------------------------ AXI ports
    genvar gp;
    generate
        for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_port
            fl_ddrc_port #(
                .AXI_DATA_W       (AXI_DATA_W),
                .AXI_ID_W         (AXI_ID_W),
                .AXI_ADDR_W       (AXI_ADDR_W),
                .LINE_BYTES       (LINE_BYTES),
                .RD_OUT           (PORT_RD_OUT),
                .WR_OUT           (PORT_WR_OUT)
            ) u_port (
                .s_axi_aclk       (s_axi_aclk[gp]),
                .s_axi_aresetn    (s_axi_aresetn[gp]),
                .s_axi_awid       (s_axi_awid[gp*AXI_ID_W +: AXI_ID_W]),
                .s_axi_awaddr     (s_axi_awaddr[gp*AXI_ADDR_W +: AXI_ADDR_W]),
                .s_axi_awlen      (s_axi_awlen[gp*8 +: 8]),
                .s_axi_awsize     (s_axi_awsize[gp*3 +: 3]),
                .s_axi_awburst    (s_axi_awburst[gp*2 +: 2]),
                .s_axi_awlock     (s_axi_awlock[gp]),
                .s_axi_awcache    (s_axi_awcache[gp*4 +: 4]),
                .s_axi_awprot     (s_axi_awprot[gp*3 +: 3]),
                .s_axi_awqos      (s_axi_awqos[gp*4 +: 4]),
                .s_axi_awvalid    (s_axi_awvalid[gp]),
                .s_axi_awready    (s_axi_awready[gp]),
                .s_axi_wdata      (s_axi_wdata[gp*AXI_DATA_W +: AXI_DATA_W]),
                .s_axi_wstrb      (s_axi_wstrb[gp*AXI_DATA_W/8 +: AXI_DATA_W/8]),
                .s_axi_wlast      (s_axi_wlast[gp]),
                .s_axi_wvalid     (s_axi_wvalid[gp]),
                .s_axi_wready     (s_axi_wready[gp]),
                .s_axi_bid        (s_axi_bid[gp*AXI_ID_W +: AXI_ID_W]),
                .s_axi_bresp      (s_axi_bresp[gp*2 +: 2]),
                .s_axi_bvalid     (s_axi_bvalid[gp]),
                .s_axi_bready     (s_axi_bready[gp]),
                .s_axi_arid       (s_axi_arid[gp*AXI_ID_W +: AXI_ID_W]),
                .s_axi_araddr     (s_axi_araddr[gp*AXI_ADDR_W +: AXI_ADDR_W]),
                .s_axi_arlen      (s_axi_arlen[gp*8 +: 8]),
                .s_axi_arsize     (s_axi_arsize[gp*3 +: 3]),
                .s_axi_arburst    (s_axi_arburst[gp*2 +: 2]),
                .s_axi_arlock     (s_axi_arlock[gp]),
                .s_axi_arcache    (s_axi_arcache[gp*4 +: 4]),
                .s_axi_arprot     (s_axi_arprot[gp*3 +: 3]),
                .s_axi_arqos      (s_axi_arqos[gp*4 +: 4]),
                .s_axi_arurgent   (s_axi_arurgent[gp]),
                .s_axi_arvalid    (s_axi_arvalid[gp]),
                .s_axi_arready    (s_axi_arready[gp]),
                .s_axi_rid        (s_axi_rid[gp*AXI_ID_W +: AXI_ID_W]),
                .s_axi_rdata      (s_axi_rdata[gp*AXI_DATA_W +: AXI_DATA_W]),
                .s_axi_rresp      (s_axi_rresp[gp*2 +: 2]),
                .s_axi_rlast      (s_axi_rlast[gp]),
                .s_axi_rvalid     (s_axi_rvalid[gp]),
                .s_axi_rready     (s_axi_rready[gp]),
                .s_qreq_n         (s_qreq_n[gp]),
                .s_qreq_n_sync    (s_qreq_n_sync[gp]),
                .core_clk         (core_clk),
                .core_rst_n       (core_rst_n),
                .rst              (rst),
                .test_en          (test_en),
                .cfg_map_limit    (cfg_map_limit),
                .cfg_port_urgent  (cfg_port_urgent[gp]),
                .cfg_urgent_qos_en(cfg_urgent_qos_en),
                .cfg_urgent_qos   (cfg_urgent_qos),
                .cfg_ctrl_en      (port_accept_en),
                .port_clk_en      (port_clk_en[gp]),
                .port_stop        (port_stop[gp]),
                .port_idle        (port_idle[gp]),
                .port_wake        (port_wake[gp]),
                .rd_req_valid     (rd_req_valid[gp]),
                .rd_req_ready     (rd_req_ready[gp]),
                .rd_req_laddr     (rd_req_laddr[gp*LADDR_W +: LADDR_W]),
                .rd_req_id        (rd_req_id[gp*AXI_ID_W +: AXI_ID_W]),
                .rd_req_qos       (rd_req_qos[gp*4 +: 4]),
                .rd_req_urgent    (rd_req_urgent[gp]),
                .rd_req_meta      (rd_req_meta[gp*META_W +: META_W]),
                .rd_req_decerr    (rd_req_decerr[gp]),
                .wr_req_valid     (wr_req_valid[gp]),
                .wr_req_ready     (wr_req_ready[gp]),
                .wr_req_laddr     (wr_req_laddr[gp*LADDR_W +: LADDR_W]),
                .wr_req_qos       (wr_req_qos[gp*4 +: 4]),
                .wr_req_data      (wr_req_data[gp*LINE_W +: LINE_W]),
                .wr_req_strb      (wr_req_strb[gp*LINE_BYTES +: LINE_BYTES]),
                .wr_req_rmw       (wr_req_rmw[gp]),
                .rsp_valid        (rsp_valid[gp]),
                .rsp_ready        (rsp_ready[gp]),
                .rsp_data         (rsp_data),
                .rsp_id           (rsp_id),
                .rsp_meta         (rsp_meta),
                .rsp_uerr         (rsp_uerr),
                .rsp_decerr       (rsp_decerr),
                .rsp_line_done    (rsp_line_done[gp])
            );
        end
    endgenerate

    // Not reset, like the port channels' synchronizers (fl_ddrc_port).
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
    // ------------------------------------------------------------------ requester side
    fl_ddrc_req #(
        .NUM_PORTS           (NUM_PORTS),
        .AXI_ID_W            (AXI_ID_W),
        .LADDR_W             (LADDR_W),
        .MAP_W               (MAP_W),
        .LINE_BYTES          (LINE_BYTES),
        .NUM_RANKS           (NUM_RANKS),
        .RANK_BITS           (RANK_BITS),
        .RDQ_DEPTH           (RDQ_DEPTH),
        .ROB_DEPTH           (ROB_DEPTH),
        .POS_W               (POS_W),
        .PW_W                (PW_W),
        .NREQ                (NREQ),
        .ROB_W               (ROB_W)
    ) u_req (
        .unit_clk            (unit_clk),
        .rst                 (rst),
        // configuration
        .cfg_scrub_en        (cfg_scrub_en),
        .cfg_scrub_interval  (cfg_scrub_interval),
        .cfg_map_limit       (cfg_map_limit),
        .cfg_map_rank_pos    (cfg_map_rank_pos),
        .cfg_bw_rd           (cfg_bw_rd),
        .cfg_bw_wr           (cfg_bw_wr),
        .cfg_urgent_grants   (cfg_urgent_grants),
        .cfg_urgent_window   (cfg_urgent_window),
        .cfg_rob_cap         (cfg_rob_cap),
        .cfg_urgent_rob_rsv  (cfg_urgent_rob_rsv),
        .cfg_urgent_rdq_rsv  (cfg_urgent_rdq_rsv),
        .cfg_arb_weight      (cfg_arb_weight),
        .cfg_arb_qos_en      (cfg_arb_qos_en),
        .cfg_arb_age_limit   (cfg_arb_age_limit),
        .cfg_sched_qos_en    (cfg_sched_qos_en),
        .cfg_sched_qos_level (cfg_sched_qos_level),
        // port requests
        .port_rd_req_valid   (rd_req_valid),
        .port_rd_req_ready   (rd_req_ready),
        .port_rd_req_laddr   (rd_req_laddr),
        .port_rd_req_id      (rd_req_id),
        .port_rd_req_qos     (rd_req_qos),
        .port_rd_req_urgent  (rd_req_urgent),
        .port_rd_req_meta    (rd_req_meta),
        .port_rd_req_decerr  (rd_req_decerr),
        .port_wr_req_valid   (wr_req_valid),
        .port_wr_req_ready   (wr_req_ready),
        .port_wr_req_laddr   (wr_req_laddr),
        .port_wr_req_qos     (wr_req_qos),
        .port_wr_req_data    (wr_req_data),
        .port_wr_req_strb    (wr_req_strb),
        .port_wr_req_rmw     (wr_req_rmw),
        // ROB responses
        .port_rsp_valid      (rsp_valid),
        .port_rsp_ready      (rsp_ready),
        .rsp_data            (rsp_data),
        .rsp_id              (rsp_id),
        .rsp_meta            (rsp_meta),
        .rsp_uerr            (rsp_uerr),
        .rsp_decerr          (rsp_decerr),
        .port_rsp_line_done  (rsp_line_done),
        // training (init)
        .train_req           (train_req),
        .train_done          (train_done),
        .train_pass          (train_pass),
        // grants (queues)
        .a_rd_valid          (a_rd_valid),
        .a_rd_laddr          (a_rd_laddr),
        .a_rd_decerr         (a_rd_decerr),
        .a_rd_urgent         (a_rd_urgent),
        .a_rd_hiqos          (a_rd_hiqos),
        .a_rd_rob_idx        (a_rd_rob_idx),
        .a_wr_valid          (a_wr_valid),
        .a_wr_laddr          (a_wr_laddr),
        .a_wr_data           (a_wr_data),
        .a_wr_strb           (a_wr_strb),
        .a_wr_rmw            (a_wr_rmw),
        .a_wr_hiqos          (a_wr_hiqos),
        .rdq_credit          (rdq_credit),
        .wb_credit           (wb_credit),
        .wb_idle             (wb_idle),
        .maint_hold          (maint_hold),
        // forwarded lines
        .fwd_req_valid       (fwd_req_valid),
        .fwd_req_ready       (fwd_req_ready),
        .fwd_valid           (fwd_valid),
        .fwd_rob_idx         (fwd_rob_idx),
        .fwd_data            (fwd_data),
        .fwd_uerr            (fwd_uerr),
        .fwd_credit          (fwd_credit),
        // command side
        .rd_issue_valid      (rd_issue_valid),
        .rd_valid            (rd_valid),
        .rd_rob_idx          (rd_rob_idx),
        .rd_data             (rd_data),
        .rd_uerr             (rd_uerr),
        .rd_cerr             (rd_cerr),
        // status and events
        .rob_empty           (rob_empty),
        .scrub_busy          (scrub_busy),
        .bw_ev_rd_grant      (bw_ev_rd_grant),
        .bw_ev_wr_grant      (bw_ev_wr_grant),
        .bw_ev_rd_held       (bw_ev_rd_held),
        .bw_ev_wr_held       (bw_ev_wr_held)
    );

    // ------------------------------------------------------------------ queue side
    fl_ddrc_queue #(
        .LADDR_W            (LADDR_W),
        .MAP_W              (MAP_W),
        .LINE_BYTES         (LINE_BYTES),
        .NUM_RANKS          (NUM_RANKS),
        .RANK_BITS          (RANK_BITS),
        .BG_W               (BG_W),
        .BA_W               (BA_W),
        .ROW_W              (ROW_W),
        .COL_W              (COL_W),
        .RDQ_DEPTH          (RDQ_DEPTH),
        .WB_LINES           (WB_LINES),
        .ROB_DEPTH          (ROB_DEPTH),
        .POS_W              (POS_W),
        .BANK_W             (BANK_W),
        .NBANK              (NBANK),
        .ROB_W              (ROB_W),
        .WB_W               (WB_W),
        .RDQ_W              (RDQ_W)
    ) u_queue (
        .unit_clk           (unit_clk),
        .rst                (rst),
        // configuration
        .cfg_map_rank_pos   (cfg_map_rank_pos),
        .cfg_map_bg_pos     (cfg_map_bg_pos),
        .cfg_map_ba_pos     (cfg_map_ba_pos),
        .cfg_map_row_pos    (cfg_map_row_pos),
        .cfg_map_col_pos    (cfg_map_col_pos),
        .cfg_map_bg_xor_en  (cfg_map_bg_xor_en),
        .cfg_map_bg_xor_pos (cfg_map_bg_xor_pos),
        .cfg_map_row_w      (cfg_map_row_w),
        .cfg_map_col_w      (cfg_map_col_w),
        .cfg_ecc_en         (cfg_ecc_en),
        // grants (arbiter)
        .a_rd_valid         (a_rd_valid),
        .a_rd_laddr         (a_rd_laddr),
        .a_rd_decerr        (a_rd_decerr),
        .a_rd_urgent        (a_rd_urgent),
        .a_rd_hiqos         (a_rd_hiqos),
        .a_rd_rob_idx       (a_rd_rob_idx),
        .a_wr_valid         (a_wr_valid),
        .a_wr_laddr         (a_wr_laddr),
        .a_wr_data          (a_wr_data),
        .a_wr_strb          (a_wr_strb),
        .a_wr_rmw           (a_wr_rmw),
        .a_wr_hiqos         (a_wr_hiqos),
        .rdq_credit         (rdq_credit),
        .wb_credit          (wb_credit),
        // forwarded lines (ROB)
        .fwd_req_valid      (fwd_req_valid),
        .fwd_req_ready      (fwd_req_ready),
        .fwd_valid          (fwd_valid),
        .fwd_rob_idx        (fwd_rob_idx),
        .fwd_data           (fwd_data),
        .fwd_uerr           (fwd_uerr),
        .fwd_credit         (fwd_credit),
        // read queue export
        .rq_valid           (rq_valid),
        .rq_bank            (rq_bank),
        .rq_row             (rq_row),
        .rq_col             (rq_col),
        .rq_tag             (rq_tag),
        .rq_hit             (rq_hit),
        .rq_urgent          (rq_urgent),
        .rq_hiqos           (rq_hiqos),
        .rq_older           (rq_older),
        .rq_act_hit         (rq_act_hit),
        .rq_alloc_hit       (rq_alloc_hit),
        .rq_alloc_bank      (rq_alloc_bank),
        // write queue export
        .wq_valid           (wq_valid),
        .wq_bank            (wq_bank),
        .wq_row             (wq_row),
        .wq_col             (wq_col),
        .wq_hit             (wq_hit),
        .wq_block           (wq_block),
        .wq_fill            (wq_fill),
        .wq_fill_rd         (wq_fill_rd),
        .wq_hiqos           (wq_hiqos),
        .wq_older           (wq_older),
        .wq_act_hit         (wq_act_hit),
        .wq_alloc_hit       (wq_alloc_hit),
        .wq_alloc_bank      (wq_alloc_bank),
        .wrq_count          (wrq_count),
        .rank_pend          (rank_pend),
        // command side
        .bank_open          (bank_open),
        .bank_row           (bank_row),
        .cmd_col_valid      (cmd_col_valid),
        .cmd_col_ap         (cmd_col_ap),
        .cmd_col_bank       (cmd_col_bank),
        .cmd_row_valid      (cmd_row_valid),
        .cmd_row_type       (cmd_row_type),
        .cmd_row_bank       (cmd_row_bank),
        .cmd_row_addr       (cmd_row_addr),
        .rd_issue_valid     (rd_issue_valid),
        .rd_issue_idx       (rd_issue_idx),
        .wr_issue_valid     (wr_issue_valid),
        .wr_issue_idx       (wr_issue_idx),
        .wr_issue_fill      (wr_issue_fill),
        // DFI datapath
        .drain_req_valid    (drain_req_valid),
        .drain_req_line     (drain_req_line),
        .drain_rsp_valid    (drain_rsp_valid),
        .drain_rsp_data     (drain_rsp_data),
        .drain_rsp_strb     (drain_rsp_strb),
        .drain_rsp_poison   (drain_rsp_poison),
        .fill_valid         (fill_valid),
        .fill_line          (fill_line),
        .fill_data          (fill_data),
        .fill_uerr          (fill_uerr),
        // status and events
        .rdq_empty          (rdq_empty),
        .wrq_empty          (wrq_empty),
        .wb_idle            (wb_idle),
        .wb_poison_ev       (wb_poison_ev)
    );

    // ------------------------------------------------------------------ command and DFI side
    fl_ddrc_cmd #(
        .DQ_W                 (DQ_W),
        .NUM_RANKS            (NUM_RANKS),
        .BG_W                 (BG_W),
        .BA_W                 (BA_W),
        .ROW_W                (ROW_W),
        .COL_W                (COL_W),
        .RDQ_DEPTH            (RDQ_DEPTH),
        .WB_LINES             (WB_LINES),
        .ROB_DEPTH            (ROB_DEPTH),
        .ECC_W                (ECC_W),
        .BANK_W               (BANK_W),
        .NBANK                (NBANK),
        .ROB_W                (ROB_W),
        .WB_W                 (WB_W),
        .RDQ_W                (RDQ_W),
        .TAG_W                (TAG_W)
    ) u_cmd (
        // clock, reset, power
        .core_clk             (core_clk),
        .rst                  (rst),
        .test_en              (test_en),
        .ctrl_sleep           (ctrl_sleep),
        // configuration
        .cfg_timing           (cfg_timing),
        .cfg_sched_mode       (cfg_sched_mode),
        .cfg_wr_hi_wm         (cfg_wr_hi_wm),
        .cfg_wr_lo_wm         (cfg_wr_lo_wm),
        .cfg_sched_age_limit  (cfg_sched_age_limit),
        .cfg_ap_en            (cfg_ap_en),
        .cfg_hist_period      (cfg_hist_period),
        .cfg_hist_hi_ratio    (cfg_hist_hi_ratio),
        .cfg_hist_lo_ratio    (cfg_hist_lo_ratio),
        .cfg_ref_en           (cfg_ref_en),
        .cfg_ref_postpone_max (cfg_ref_postpone_max),
        .cfg_fgr_mode         (cfg_fgr_mode),
        .cfg_zq_en            (cfg_zq_en),
        .cfg_zq_interval      (cfg_zq_interval),
        .cfg_odt_wr_map       (cfg_odt_wr_map),
        .cfg_odt_rd_map       (cfg_odt_rd_map),
        .cfg_ecc_en           (cfg_ecc_en),
        .cfg_inj_arm          (cfg_inj_arm),
        .cfg_inj_data_mask    (cfg_inj_data_mask),
        .cfg_inj_ecc_mask     (cfg_inj_ecc_mask),
        .cfg_init_seq         (cfg_init_seq),
        .cfg_init_len         (cfg_init_len),
        .cfg_init_start       (cfg_init_start),
        .cfg_train_en         (cfg_train_en),
        .cfg_apply_seq        (cfg_apply_seq),
        .cfg_apply_len        (cfg_apply_len),
        .cfg_apply_done       (cfg_apply_done),
        .cfg_ctrlupd_interval (cfg_ctrlupd_interval),
        .cfg_ctrlupd_max      (cfg_ctrlupd_max),
        .cfg_ctrlupd_timeout  (cfg_ctrlupd_timeout),
        // grants (arbiter)
        .a_rd_valid           (a_rd_valid),
        .a_wr_valid           (a_wr_valid),
        // read queue export
        .rq_valid             (rq_valid),
        .rq_bank              (rq_bank),
        .rq_row               (rq_row),
        .rq_col               (rq_col),
        .rq_tag               (rq_tag),
        .rq_hit               (rq_hit),
        .rq_urgent            (rq_urgent),
        .rq_hiqos             (rq_hiqos),
        .rq_older             (rq_older),
        .rq_act_hit           (rq_act_hit),
        .rq_alloc_hit         (rq_alloc_hit),
        .rq_alloc_bank        (rq_alloc_bank),
        // write queue export
        .wq_valid             (wq_valid),
        .wq_bank              (wq_bank),
        .wq_row               (wq_row),
        .wq_col               (wq_col),
        .wq_hit               (wq_hit),
        .wq_block             (wq_block),
        .wq_fill              (wq_fill),
        .wq_fill_rd           (wq_fill_rd),
        .wq_hiqos             (wq_hiqos),
        .wq_older             (wq_older),
        .wq_act_hit           (wq_act_hit),
        .wq_alloc_hit         (wq_alloc_hit),
        .wq_alloc_bank        (wq_alloc_bank),
        .wrq_count            (wrq_count),
        .rank_pend            (rank_pend),
        // command bus, issue
        .cmd_col_valid        (cmd_col_valid),
        .cmd_col_ap           (cmd_col_ap),
        .cmd_col_bank         (cmd_col_bank),
        .cmd_row_valid        (cmd_row_valid),
        .cmd_row_type         (cmd_row_type),
        .cmd_row_bank         (cmd_row_bank),
        .cmd_row_addr         (cmd_row_addr),
        .bank_open            (bank_open),
        .bank_row             (bank_row),
        .rd_issue_valid       (rd_issue_valid),
        .rd_issue_idx         (rd_issue_idx),
        .wr_issue_valid       (wr_issue_valid),
        .wr_issue_idx         (wr_issue_idx),
        .wr_issue_fill        (wr_issue_fill),
        // write buffer and ROB
        .drain_req_valid      (drain_req_valid),
        .drain_req_line       (drain_req_line),
        .drain_rsp_valid      (drain_rsp_valid),
        .drain_rsp_data       (drain_rsp_data),
        .drain_rsp_strb       (drain_rsp_strb),
        .drain_rsp_poison     (drain_rsp_poison),
        .fill_valid           (fill_valid),
        .fill_line            (fill_line),
        .fill_data            (fill_data),
        .fill_uerr            (fill_uerr),
        .rd_valid             (rd_valid),
        .rd_rob_idx           (rd_rob_idx),
        .rd_data              (rd_data),
        .rd_uerr              (rd_uerr),
        .rd_cerr              (rd_cerr),
        // power manager
        .pwr_req_valid        (pwr_req_valid),
        .pwr_req_type         (pwr_req_type),
        .pwr_req_rank         (pwr_req_rank),
        .pwr_req_ready        (pwr_req_ready),
        .rank_block           (rank_block),
        .rank_sr              (rank_sr),
        .rank_sre_pend        (rank_sre_pend),
        .freq_list            (freq_list),
        .freq_phy_busy        (freq_phy_busy),
        .freq_ref_restart     (freq_ref_restart),
        .maint_due            (maint_due),
        .sre_block            (sre_block),
        .init_list_owed       (init_list_owed),
        // training (scrubber)
        .train_req            (train_req),
        .train_done           (train_done),
        // status and events
        .sched_idle           (sched_idle),
        .dp_idle              (dp_idle),
        .init_done            (init_done),
        .init_ready           (init_ready),
        .init_mrs_busy        (init_mrs_busy),
        .init_seq_err         (init_seq_err),
        .init_phy_lost        (init_phy_lost),
        .ctrlupd_err          (ctrlupd_err),
        .sched_table          (sched_table),
        .ref_pending          (ref_pending),
        .inj_done             (inj_done),
        .ecc_ev_cerr          (ecc_ev_cerr),
        .ecc_ev_uerr          (ecc_ev_uerr),
        .ecc_ev_bank          (ecc_ev_bank),
        .ecc_ev_row           (ecc_ev_row),
        .ecc_ev_col           (ecc_ev_col),
        .ecc_ev_syndrome      (ecc_ev_syndrome),
        .ev_row_hit           (ev_row_hit),
        .ev_row_miss          (ev_row_miss),
        .ev_rd_data           (ev_rd_data),
        .ev_wr_data           (ev_wr_data),
        .ev_refresh           (ev_refresh),
        // DFI
        .dfi_address          ({dfi_address_p3, dfi_address_p2, dfi_address_p1, dfi_address_p0}),
        .dfi_bank             ({dfi_bank_p3, dfi_bank_p2, dfi_bank_p1, dfi_bank_p0}),
        .dfi_bg               ({dfi_bg_p3, dfi_bg_p2, dfi_bg_p1, dfi_bg_p0}),
        .dfi_act_n            ({dfi_act_n_p3, dfi_act_n_p2, dfi_act_n_p1, dfi_act_n_p0}),
        .dfi_cs_n             ({dfi_cs_n_p3, dfi_cs_n_p2, dfi_cs_n_p1, dfi_cs_n_p0}),
        .dfi_cke              ({dfi_cke_p3, dfi_cke_p2, dfi_cke_p1, dfi_cke_p0}),
        .dfi_odt              ({dfi_odt_p3, dfi_odt_p2, dfi_odt_p1, dfi_odt_p0}),
        .dfi_reset_n          ({dfi_reset_n_p3, dfi_reset_n_p2, dfi_reset_n_p1, dfi_reset_n_p0}),
        .dfi_wrdata_en        ({dfi_wrdata_en_p3, dfi_wrdata_en_p2, dfi_wrdata_en_p1,
                                dfi_wrdata_en_p0}),
        .dfi_wrdata           ({dfi_wrdata_p3, dfi_wrdata_p2, dfi_wrdata_p1, dfi_wrdata_p0}),
        .dfi_wrdata_mask      ({dfi_wrdata_mask_p3, dfi_wrdata_mask_p2, dfi_wrdata_mask_p1,
                                dfi_wrdata_mask_p0}),
        .dfi_rddata_en        ({dfi_rddata_en_p3, dfi_rddata_en_p2, dfi_rddata_en_p1,
                                dfi_rddata_en_p0}),
        .dfi_rddata           ({dfi_rddata_p3, dfi_rddata_p2, dfi_rddata_p1, dfi_rddata_p0}),
        .dfi_rddata_valid     ({dfi_rddata_valid_p3, dfi_rddata_valid_p2, dfi_rddata_valid_p1,
                                dfi_rddata_valid_p0}),
        .init_dfi_start       (init_dfi_start),
        .dfi_init_complete    (dfi_init_complete),
        .dfi_ctrlupd_req      (dfi_ctrlupd_req),
        .dfi_ctrlupd_ack      (dfi_ctrlupd_ack),
        .dfi_phyupd_req       (dfi_phyupd_req),
        .dfi_phyupd_type      (dfi_phyupd_type),
        .dfi_phyupd_ack       (dfi_phyupd_ack)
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
        .maint_hold     (maint_hold),
        .rank_pend      (rank_pend),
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
