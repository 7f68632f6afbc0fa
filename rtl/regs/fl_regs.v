// fl_regs: APB4 register file (doc/registers.rst). The registers live in the core clock
// domain behind fl_apb_cdc, so every configuration output is a core-domain register and no
// per-register crossing exists. One access at a time: a request is decoded and answered in
// the cycle after it is taken (rdata, slverr); configuration outputs change in that cycle.
// Refused accesses (unmapped, a write to a read-only register, a write with PPROT[1] set:
// non-secure) answer PSLVERR and set IRQ_RAW.apb_err; non-secure reads are served. Address
// map writes go to the shadow set, checked and applied in fl_regs_map. The active timing set
// is loaded from the shadow set on init_start, and on timing_apply once every rank is in
// self-refresh; an illegal shadow set is refused.
// irq is the OR of IRQ_RAW & IRQ_EN, registered in the core domain. The second timing set and
// the frequency change registers are in fl_regs_fsp; while a change is busy, writes to either
// timing set, the lists of the sets and FREQ_CFG are refused.
// Clock gates (doc/units/regs.rst, "Clock gating"): the flops written only by an access, an
// apply or an event pulse run on gated clocks enabled by those; test_en forces them on.
`include "fl_defs.vh"

module fl_regs #(
    parameter integer NUM_PORTS  = 6,
    parameter integer NREQ       = 7,
    parameter integer NUM_RANKS  = 2,
    parameter integer LADDR_W    = 34,
    parameter integer MAP_W      = 28,
    parameter integer RANK_BITS  = 1,
    parameter integer BG_W       = 2,
    parameter integer BA_W       = 2,
    parameter integer ROW_W      = 16,
    parameter integer COL_W      = 10,
    parameter integer BANK_W     = 5,
    parameter integer DQ_W       = 64,
    parameter integer DEVICE_X16 = 0,
    parameter integer RDQ_DEPTH  = 32,
    parameter integer WB_LINES   = 32,
    parameter integer ROB_DEPTH  = 64,
    parameter integer POS_W      = 5,
    parameter integer PW_W       = 4,
    parameter integer LINE_BYTES = 64
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         test_en,              // forces the clock gates on
    // APB4 slave (APB clock domain)
    input  wire                         apb_pclk,
    input  wire                         apb_rst,
    input  wire                         s_apb_psel,
    input  wire                         s_apb_penable,
    input  wire                         s_apb_pwrite,
    input  wire [11:0]                  s_apb_paddr,
    input  wire [31:0]                  s_apb_pwdata,
    input  wire [3:0]                   s_apb_pstrb,
    input  wire [2:0]                   s_apb_pprot,
    output wire [31:0]                  s_apb_prdata,
    output wire                         s_apb_pready,
    output wire                         s_apb_pslverr,
    // interrupt
    output reg                          irq,
    // configuration
    output wire [`FL_TM_W-1:0]          cfg_timing,
    output wire [LADDR_W-1:0]           cfg_map_limit,
    output wire [POS_W-1:0]             cfg_map_rank_pos,
    output wire [POS_W-1:0]             cfg_map_bg_pos,
    output wire [POS_W-1:0]             cfg_map_ba_pos,
    output wire [POS_W-1:0]             cfg_map_row_pos,
    output wire [POS_W-1:0]             cfg_map_col_pos,
    output wire                         cfg_map_bg_xor_en,
    output wire [POS_W-1:0]             cfg_map_bg_xor_pos,
    output wire [4:0]                   cfg_map_row_w,        // row address bits used
    output wire [3:0]                   cfg_map_col_w,        // column address bits used
    output wire [NREQ*PW_W-1:0]         cfg_arb_weight,
    output wire                         cfg_arb_qos_en,
    output wire [7:0]                   cfg_arb_age_limit,
    output wire [NUM_PORTS-1:0]         cfg_port_urgent,
    output wire                         cfg_urgent_qos_en,
    output wire [3:0]                   cfg_urgent_qos,
    output wire [`FL_SCHED_MODE_W-1:0]  cfg_sched_mode,
    output wire [7:0]                   cfg_wr_hi_wm,
    output wire [7:0]                   cfg_wr_lo_wm,
    output wire [7:0]                   cfg_sched_age_limit,
    output wire                         cfg_sched_qos_en,     // AxQOS in the scheduler
    output wire [3:0]                   cfg_sched_qos_level,  // high QoS from this AxQOS
    output wire                         cfg_ap_en,
    output wire [15:0]                  cfg_hist_period,
    output wire [7:0]                   cfg_hist_hi_ratio,
    output wire [7:0]                   cfg_hist_lo_ratio,
    output wire                         cfg_ref_en,
    output wire [3:0]                   cfg_ref_postpone_max,
    output wire [`FL_FGR_W-1:0]         cfg_fgr_mode,   // active fine-granularity mode
    output wire                         cfg_zq_en,
    output wire [15:0]                  cfg_zq_interval,
    output wire                         cfg_ecc_en,
    output wire                         cfg_inj_arm,
    output wire [DQ_W-1:0]              cfg_inj_data_mask,
    output wire [7:0]                   cfg_inj_ecc_mask,
    output wire                         cfg_scrub_en,
    output wire [15:0]                  cfg_scrub_interval,
    output wire                         cfg_pd_en,
    output wire [15:0]                  cfg_pd_idle,
    output wire                         cfg_sr_en,
    output wire [23:0]                  cfg_sr_idle,
    output wire [15:0]                  cfg_q_timeout,
    output wire                         cfg_cg_en,
    output wire                         cfg_sw_sr_req,
    output wire [3:0]                   cfg_lp_wakeup,
    output wire [15:0]                  cfg_ctrlupd_interval,
    output wire [15:0]                  cfg_ctrlupd_max,      // cycles, 0 = no forced update
    output wire [7:0]                   cfg_ctrlupd_timeout,  // acknowledge time-out, cycles
    output wire [NUM_RANKS*NUM_RANKS-1:0] cfg_odt_wr_map,     // [r*NUM_RANKS +: NUM_RANKS]
    output wire [NUM_RANKS*NUM_RANKS-1:0] cfg_odt_rd_map,
    output wire [NREQ*8-1:0]            cfg_rob_cap,          // requester k at [8k +: 8]
    output wire [7:0]                   cfg_urgent_rob_rsv,
    output wire [7:0]                   cfg_urgent_rdq_rsv,
    output wire [NUM_PORTS*32-1:0]      cfg_bw_rd,            // BW_RD of port p at [32p +: 32]
    output wire [NUM_PORTS*32-1:0]      cfg_bw_wr,
    output wire [7:0]                   cfg_urgent_grants,
    output wire [15:0]                  cfg_urgent_window,
    output wire [511:0]                 cfg_init_seq,
    output wire [3:0]                   cfg_init_len,
    output wire [255:0]                 cfg_apply_seq,        // APPLY_SEQ k at [32k +: 32]
    output wire [3:0]                   cfg_apply_len,
    output wire                         cfg_apply_done,       // pulse: set applied in SR
    output wire                         cfg_init_start,
    output wire                         cfg_train_en,
    output wire                         cfg_ctrl_en,
    // frequency change (fl_power_freq)
    output wire                         cfg_freq_req,         // pulse: FREQ_CTRL.req
    output wire                         cfg_freq_target,
    output wire [4:0]                   cfg_freq0,            // dfi_frequency index, set 0
    output wire [4:0]                   cfg_freq1,            // dfi_frequency index, set 1
    output wire [7:0]                   cfg_freq_timeout,
    output wire                         freq_set_bad,         // checked set refused (registered)
    input  wire                         freq_busy,
    input  wire                         freq_active,          // active timing set
    input  wire                         freq_sel,             // set checked: target while busy
    input  wire                         freq_list,            // post-load list: the set's FSP_SEQ
    input  wire                         freq_load,            // pulse: load the checked set
    input  wire                         ev_freq_done,
    input  wire                         ev_freq_refused,
    input  wire                         ev_freq_timeout,
    // status and events
    input  wire                         init_done,
    input  wire                         init_ready,           // ports may take requests
    input  wire                         map_idle,             // nothing outstanding
    input  wire                         init_mrs_busy,
    input  wire                         init_seq_err,         // level
    input  wire                         init_phy_lost,        // level
    input  wire                         ctrlupd_err,          // pulse
    input  wire                         train_done,
    input  wire [NUM_RANKS-1:0]         train_pass,
    input  wire                         inj_done,
    input  wire                         ecc_ev_cerr,
    input  wire                         ecc_ev_uerr,
    input  wire [BANK_W-1:0]            ecc_ev_bank,
    input  wire [ROW_W-1:0]             ecc_ev_row,
    input  wire [COL_W-1:0]             ecc_ev_col,
    input  wire [7:0]                   ecc_ev_syndrome,
    input  wire                         wb_poison_ev,
    input  wire                         ev_row_hit,
    input  wire                         ev_row_miss,
    input  wire                         ev_rd_data,
    input  wire                         ev_wr_data,
    input  wire                         ev_refresh,
    input  wire [NUM_RANKS*4-1:0]       ref_pending,
    input  wire [`FL_TABLE_W-1:0]       sched_table,
    input  wire [NUM_RANKS*3-1:0]       pwr_state,
    input  wire [NUM_RANKS-1:0]         rank_sr,
    input  wire [NUM_PORTS-1:0]         bw_ev_rd_grant,       // per port, from fl_arb_bw
    input  wire [NUM_PORTS-1:0]         bw_ev_wr_grant,
    input  wire [NUM_PORTS-1:0]         bw_ev_rd_held,
    input  wire [NUM_PORTS-1:0]         bw_ev_wr_held
);

    // ------------------------------------------------------------------ register offsets
    // Offsets of the registers held here; the other blocks decode their own.
    localparam [11:0] A_ID = 12'h000;
    localparam [11:0] A_HW_CFG = 12'h004;
    localparam [11:0] A_STATUS = 12'h00C;
    localparam [11:0] A_REF_STATUS = 12'h2C0;

    // HW_CFG: {ROB depth - 1, write buffer lines, read queue depth, 0, x16, 32-bit channel,
    // two ranks, 0, ports}.
    localparam integer HW_ROB_I = ROB_DEPTH - 1;
    localparam [7:0] HW_ROB = HW_ROB_I[7:0];
    localparam [7:0] HW_WB = WB_LINES[7:0];
    localparam [7:0] HW_RDQ = RDQ_DEPTH[7:0];
    localparam [0:0] HW_X16 = (DEVICE_X16 != 0);
    localparam [0:0] HW_DQ32 = (DQ_W == 32);
    localparam [0:0] HW_RANKS = (NUM_RANKS > 1);
    localparam [2:0] HW_PORTS = NUM_PORTS[2:0];
    localparam [31:0] HW_CFG = {
        HW_ROB, HW_WB, HW_RDQ, 1'b0, HW_X16, HW_DQ32, HW_RANKS, 1'b0, HW_PORTS
    };

    // ------------------------------------------------------------------ APB crossing
    wire        reg_valid;
    wire        reg_ready;
    wire        reg_write;
    wire [11:0] reg_addr;
    wire [31:0] reg_wdata;
    wire [3:0]  reg_strb;
    // Only PPROT[1] (non-secure) decides a write; privilege and instruction are not used.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [2:0]  reg_prot;
    /* verilator lint_on UNUSEDSIGNAL */
    wire        reg_rsp_ready;
    reg         rsp_valid_reg;
    reg  [31:0] rsp_rdata_reg;
    reg         rsp_slverr_reg;

    fl_apb_cdc u_apb_cdc (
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
        .clk            (clk),
        .rst            (rst),
        .reg_valid      (reg_valid),
        .reg_ready      (reg_ready),
        .reg_write      (reg_write),
        .reg_addr       (reg_addr),
        .reg_wdata      (reg_wdata),
        .reg_strb       (reg_strb),
        .reg_prot       (reg_prot),
        .reg_rsp_ready  (reg_rsp_ready),
        .reg_rsp_valid  (rsp_valid_reg),
        .reg_rsp_rdata  (rsp_rdata_reg),
        .reg_rsp_slverr (rsp_slverr_reg)
    );

    // A request is taken only while the answer crossing is idle and no answer is pending.
    assign reg_ready = reg_rsp_ready && !rsp_valid_reg;
    wire acc   = reg_valid && reg_ready;
    wire wr    = acc && reg_write;
    wire [31:0] wmask = {{8{reg_strb[3]}}, {8{reg_strb[2]}}, {8{reg_strb[1]}}, {8{reg_strb[0]}}};

    // ------------------------------------------------------------------ clock gates
    // Core-side state changes only with an APB access, an event from the units, a timing-set
    // apply or a frequency-change load, so each group below runs on a gated clock whose enable
    // is an OR of registers: acc_wake (a request waits in the crossing, reg_valid, or was
    // answered in the cycle before, rsp_valid_reg, in which a write's pulses fall and the
    // address-map check of a written shadow register is recomputed), the pending apply, the
    // frequency-change load (a state decode of fl_power_freq) and the one-cycle event pulses a
    // group counts (each a register in its unit). An event is seen in the cycle it arrives:
    // its own pulse opens the gate for that edge. The reset runs every clock. On clk stay: the
    // crossing, the answer valid, the interrupt block, ECC_INJ.done, the applied pulse, the
    // sticky FREQ_STAT bits, the timing-set check, the pending apply, CYCLES.
    wire                 acc_wake = reg_valid || rsp_valid_reg;
    wire                 cfg_clk;     // registers written by an access, answer data
    wire                 tm_clk;      // timing sets, active refresh mode
    wire                 perf_clk;    // performance counters and their snapshot
    wire                 ecc_clk;     // ECC counters and logs
    wire [NUM_PORTS-1:0] bw_cnt_clk;  // bandwidth counters of port p
    wire                 apply_pend;

    fl_clk_gate u_cfg_cg (
        .clk_in  (clk),
        .en      (rst || acc_wake),
        .test_en (test_en),
        .clk_out (cfg_clk)
    );

    fl_clk_gate u_tm_cg (
        .clk_in  (clk),
        .en      (rst || acc_wake || apply_pend || freq_load),
        .test_en (test_en),
        .clk_out (tm_clk)
    );

    fl_clk_gate u_perf_cg (
        .clk_in  (clk),
        .en      (rst || acc_wake || ev_rd_data || ev_wr_data || ev_row_hit || ev_row_miss ||
                  ev_refresh),
        .test_en (test_en),
        .clk_out (perf_clk)
    );

    fl_clk_gate u_ecc_cg (
        .clk_in  (clk),
        .en      (rst || acc_wake || ecc_ev_cerr || ecc_ev_uerr || wb_poison_ev),
        .test_en (test_en),
        .clk_out (ecc_clk)
    );

    genvar gp;
    generate
        for (gp = 0; gp < NUM_PORTS; gp = gp + 1) begin : g_bw_cg
            fl_clk_gate u_cg (
                .clk_in  (clk),
                .en      (rst || acc_wake || bw_ev_rd_grant[gp] || bw_ev_wr_grant[gp] ||
                          bw_ev_rd_held[gp] || bw_ev_wr_held[gp]),
                .test_en (test_en),
                .clk_out (bw_cnt_clk[gp])
            );
        end
    endgenerate

    // ------------------------------------------------------------------ address decode
    // Every block decodes its own registers (dec_rw, dec_ro) and returns their read data;
    // ID, HW_CFG, STATUS and REF_STATUS are here.
    wire        ctrl_dec_rw;  // control registers and lists (fl_regs_ctrl)
    wire [31:0] ctrl_rdata;
    wire        irq_dec_rw;   // IRQ_RAW, IRQ_EN (fl_regs_irq)
    wire        irq_dec_ro;   // IRQ_STATUS
    wire [31:0] irq_rdata;
    wire        fsp_hit;     // FREQ_*, FSP_SEQ0/1, T1_SET (fl_regs_fsp)
    wire        fsp_lock;    // of those, the ones not written while a change is busy
    wire [31:0] fsp_rdata;
    wire        map_dec_rw;  // MAP0, MAP1, MAP_LIMIT, MAP2, shadow window (fl_regs_map)
    wire [31:0] map_rdata;
    wire        tm_dec_rw;   // T_SHADOW (fl_regs_timing)
    wire        tm_dec_ro;   // T_ACTIVE
    wire [31:0] tm_rdata;
    wire        stat_dec_rw; // PERF_CTRL (fl_regs_stat)
    wire        stat_dec_ro; // ECC counters and logs, performance counters
    wire [31:0] stat_rdata;
    wire [255:0] apply_seq_words;
    wire [3:0]  apply_len;
    wire [`FL_TM_W-1:0] set1_timing;  // timing set 1 (T1_SET)
    wire [`FL_TM_W-1:0] tm_reset;     // reset values of the timing set
    wire [255:0] fsp_seq;             // FSP_SEQ list of freq_sel
    wire [3:0]  fsp_len;
    reg         freq_busy_q_reg;
    // Bandwidth regulator registers (0x400 .. 0x4C0): decoded and read in fl_regs_bw.
    wire        bw_dec_rw;
    wire        bw_dec_ro;
    wire [31:0] bw_rdata;

    reg         dec_rw;      // a read-write register
    reg         dec_ro;      // a read-only register
    always @* begin
        dec_rw = 1'b0;
        dec_ro = 1'b0;
        case (reg_addr)
            A_ID, A_HW_CFG, A_STATUS, A_REF_STATUS: dec_ro = 1'b1;
            default: begin
                dec_rw = ctrl_dec_rw || irq_dec_rw || map_dec_rw || tm_dec_rw || fsp_hit
                         || stat_dec_rw || bw_dec_rw;
                dec_ro = irq_dec_ro || tm_dec_ro || stat_dec_ro || bw_dec_ro;
            end
        endcase
        if (reg_addr[1:0] != 2'b00) begin
            dec_rw = 1'b0;
            dec_ro = 1'b0;
        end
    end

    wire refuse = (reg_write && reg_prot[1]) || !(dec_rw || dec_ro) || (reg_write && dec_ro)
                  || (reg_write && freq_busy && (tm_dec_rw || fsp_lock));
    wire wr_ok  = wr && !refuse;

    // ------------------------------------------------------------------ control registers
    wire                 init_req;       // CTRL.init_start before initialization
    wire                 apply_req;      // CTRL.timing_apply
    wire                 map_apply_req;  // CTRL.map_apply
    wire                 inj_arm_req;    // ECC_INJ.arm
    wire                 ref_fgr_err;    // REF.fgr_mode written with the reserved value
    wire [`FL_FGR_W-1:0] ref_fgr;
    reg                  inj_done_reg;
    reg                  apply_pulse_reg;
    reg  [`FL_FGR_W-1:0] fgr_active_reg;

    fl_regs_ctrl #(
        .NUM_PORTS           (NUM_PORTS),
        .NREQ                (NREQ),
        .NUM_RANKS           (NUM_RANKS),
        .DQ_W                (DQ_W),
        .RDQ_DEPTH           (RDQ_DEPTH),
        .WB_LINES            (WB_LINES),
        .ROB_DEPTH           (ROB_DEPTH),
        .PW_W                (PW_W)
    ) u_ctrl (
        .clk                 (cfg_clk),
        .rst                 (rst),
        .reg_addr            (reg_addr),
        .reg_wr              (wr_ok),
        .reg_wdata           (reg_wdata),
        .reg_wmask           (wmask),
        .init_done           (init_done),
        .inj_done_st         (inj_done_reg),
        .dec_rw              (ctrl_dec_rw),
        .rdata               (ctrl_rdata),
        .init_req            (init_req),
        .apply_req           (apply_req),
        .map_apply_req       (map_apply_req),
        .inj_arm_req         (inj_arm_req),
        .ref_fgr_err         (ref_fgr_err),
        .ref_fgr             (ref_fgr),
        .cfg_ctrl_en         (cfg_ctrl_en),
        .cfg_init_start      (cfg_init_start),
        .cfg_train_en        (cfg_train_en),
        .cfg_ecc_en          (cfg_ecc_en),
        .cfg_ref_en          (cfg_ref_en),
        .cfg_zq_en           (cfg_zq_en),
        .cfg_ap_en           (cfg_ap_en),
        .cfg_cg_en           (cfg_cg_en),
        .cfg_pd_en           (cfg_pd_en),
        .cfg_sr_en           (cfg_sr_en),
        .cfg_sw_sr_req       (cfg_sw_sr_req),
        .cfg_scrub_en        (cfg_scrub_en),
        .cfg_sched_mode      (cfg_sched_mode),
        .cfg_sched_age_limit (cfg_sched_age_limit),
        .cfg_sched_qos_en    (cfg_sched_qos_en),
        .cfg_sched_qos_level (cfg_sched_qos_level),
        .cfg_wr_hi_wm        (cfg_wr_hi_wm),
        .cfg_wr_lo_wm        (cfg_wr_lo_wm),
        .cfg_hist_period     (cfg_hist_period),
        .cfg_hist_hi_ratio   (cfg_hist_hi_ratio),
        .cfg_hist_lo_ratio   (cfg_hist_lo_ratio),
        .cfg_arb_qos_en      (cfg_arb_qos_en),
        .cfg_urgent_qos_en   (cfg_urgent_qos_en),
        .cfg_urgent_qos      (cfg_urgent_qos),
        .cfg_arb_age_limit   (cfg_arb_age_limit),
        .cfg_port_urgent     (cfg_port_urgent),
        .cfg_arb_weight      (cfg_arb_weight),
        .cfg_ref_postpone_max(cfg_ref_postpone_max),
        .cfg_zq_interval     (cfg_zq_interval),
        .cfg_pd_idle         (cfg_pd_idle),
        .cfg_q_timeout       (cfg_q_timeout),
        .cfg_sr_idle         (cfg_sr_idle),
        .cfg_lp_wakeup       (cfg_lp_wakeup),
        .cfg_scrub_interval  (cfg_scrub_interval),
        .cfg_ctrlupd_interval(cfg_ctrlupd_interval),
        .cfg_ctrlupd_max     (cfg_ctrlupd_max),
        .cfg_ctrlupd_timeout (cfg_ctrlupd_timeout),
        .cfg_odt_wr_map      (cfg_odt_wr_map),
        .cfg_odt_rd_map      (cfg_odt_rd_map),
        .cfg_rob_cap         (cfg_rob_cap),
        .cfg_urgent_rob_rsv  (cfg_urgent_rob_rsv),
        .cfg_urgent_rdq_rsv  (cfg_urgent_rdq_rsv),
        .cfg_inj_arm         (cfg_inj_arm),
        .cfg_inj_data_mask   (cfg_inj_data_mask),
        .cfg_inj_ecc_mask    (cfg_inj_ecc_mask),
        .cfg_init_seq        (cfg_init_seq),
        .cfg_init_len        (cfg_init_len),
        .apply_seq_words     (apply_seq_words),
        .apply_len           (apply_len)
    );

    // ------------------------------------------------------------------ address map
    wire            map_err;
    wire            map_refused;

    fl_regs_map #(
        .LADDR_W          (LADDR_W),
        .MAP_W            (MAP_W),
        .RANK_BITS        (RANK_BITS),
        .BG_W             (BG_W),
        .BA_W             (BA_W),
        .ROW_W            (ROW_W),
        .COL_W            (COL_W),
        .DQ_W             (DQ_W),
        .POS_W            (POS_W)
    ) u_map (
        .clk              (cfg_clk),
        .rst              (rst),
        .reg_addr         (reg_addr),
        .reg_wr           (wr_ok),
        .reg_wdata        (reg_wdata),
        .reg_wmask        (wmask),
        .map_apply_req    (map_apply_req),
        .init_req         (init_req),
        .init_done        (init_done),
        .map_idle         (map_idle),
        .dec_rw           (map_dec_rw),
        .rdata            (map_rdata),
        .map_err          (map_err),
        .map_refused      (map_refused),
        .cfg_map_limit    (cfg_map_limit),
        .cfg_map_rank_pos (cfg_map_rank_pos),
        .cfg_map_bg_pos   (cfg_map_bg_pos),
        .cfg_map_ba_pos   (cfg_map_ba_pos),
        .cfg_map_row_pos  (cfg_map_row_pos),
        .cfg_map_col_pos  (cfg_map_col_pos),
        .cfg_map_bg_xor_en(cfg_map_bg_xor_en),
        .cfg_map_bg_xor_pos(cfg_map_bg_xor_pos),
        .cfg_map_row_w    (cfg_map_row_w),
        .cfg_map_col_w    (cfg_map_col_w)
    );

    // ------------------------------------------------------------------ timing set
    wire        apply_ok;
    wire        apply_err;

    fl_regs_timing #(
        .DEVICE_X16(DEVICE_X16)
    ) u_timing (
        .clk            (clk),
        .set_clk        (tm_clk),
        .rst            (rst),
        .reg_addr       (reg_addr),
        .reg_wr         (wr_ok),
        .reg_wdata      (reg_wdata[15:0]),
        .reg_wmask      (wmask[15:0]),
        .dec_rw         (tm_dec_rw),
        .dec_ro         (tm_dec_ro),
        .rdata          (tm_rdata),
        .apply_req      (apply_req),
        .init_req       (init_req),
        .all_sr         (&rank_sr),
        .set1_timing    (set1_timing),
        .src_sel        (freq_sel),
        .freq_load      (freq_load),
        .apply_hold     (freq_busy || freq_busy_q_reg),
        .tm_reset       (tm_reset),
        .apply_seq      (freq_busy ? fsp_seq : apply_seq_words),
        .apply_len      (freq_busy ? fsp_len : apply_len),
        .cfg_timing     (cfg_timing),
        .apply_pend     (apply_pend),
        .apply_ok       (apply_ok),
        .apply_err      (apply_err),
        .set_bad        (freq_set_bad)
    );

    // ------------------------------------------------------------------ second set, frequency

    fl_regs_fsp u_fsp (
        .clk             (clk),
        .cfg_clk         (cfg_clk),
        .rst             (rst),
        .reg_addr        (reg_addr),
        .reg_wdata       (reg_wdata),
        .reg_wmask       (wmask),
        .reg_wr          (wr_ok),
        .fsp_hit         (fsp_hit),
        .fsp_lock        (fsp_lock),
        .fsp_rdata       (fsp_rdata),
        .tm_reset        (tm_reset),
        .set1_timing     (set1_timing),
        .list_sel        (freq_sel),
        .fsp_seq         (fsp_seq),
        .fsp_len         (fsp_len),
        .freq_req        (cfg_freq_req),
        .freq_target     (cfg_freq_target),
        .cfg_freq0       (cfg_freq0),
        .cfg_freq1       (cfg_freq1),
        .cfg_freq_timeout(cfg_freq_timeout),
        .freq_active     (freq_active),
        .freq_busy       (freq_busy),
        .ev_refused      (ev_freq_refused),
        .ev_timeout      (ev_freq_timeout)
    );

    // The check follows src_sel one cycle late: no CTRL.timing_apply load in the cycle after
    // a change ends.
    always @(posedge clk) begin
        if (rst) begin
            freq_busy_q_reg <= 1'b0;
        end else begin
            freq_busy_q_reg <= freq_busy;
        end
    end

    // The active fine-granularity mode is taken with the timing set (init_start, apply): the
    // refresh interval and tRFC change together, with every rank in self-refresh or before
    // initialization.
    always @(posedge tm_clk) begin
        if (rst) begin
            fgr_active_reg <= `FL_FGR_1X;
        end else if (apply_ok && ref_fgr != `FL_FGR_RSVD) begin
            fgr_active_reg <= ref_fgr;
        end
    end

    // Applied pulse (a timing set applied in self-refresh) and ECC_INJ.done (set by the
    // injection, cleared by the next arm).
    always @(posedge clk) begin
        if (rst) begin
            inj_done_reg    <= 1'b0;
            apply_pulse_reg <= 1'b0;
        end else begin
            apply_pulse_reg <= apply_ok && !init_req;
            if (inj_arm_req) begin
                inj_done_reg <= 1'b0;
            end else if (inj_done) begin
                inj_done_reg <= 1'b1;
            end
        end
    end

    // ------------------------------------------------------------------ statistics
    wire perf_clear;

    fl_regs_bw #(
        .NUM_PORTS        (NUM_PORTS),
        .LINE_BYTES       (LINE_BYTES)
    ) u_bw (
        .clk              (cfg_clk),
        .cnt_clk          (bw_cnt_clk),
        .rst              (rst),
        .reg_addr         (reg_addr),
        .reg_wr           (wr_ok),
        .reg_wdata        (reg_wdata),
        .reg_wmask        (wmask),
        .perf_clear       (perf_clear),
        .dec_rw           (bw_dec_rw),
        .dec_ro           (bw_dec_ro),
        .rdata            (bw_rdata),
        .cfg_bw_rd        (cfg_bw_rd),
        .cfg_bw_wr        (cfg_bw_wr),
        .cfg_urgent_grants(cfg_urgent_grants),
        .cfg_urgent_window(cfg_urgent_window),
        .ev_rd_grant      (bw_ev_rd_grant),
        .ev_wr_grant      (bw_ev_wr_grant),
        .ev_rd_held       (bw_ev_rd_held),
        .ev_wr_held       (bw_ev_wr_held)
    );

    wire            ce_clear;
    wire            ue_clear;
    wire            poison_clear;

    fl_regs_stat #(
        .BANK_W         (BANK_W),
        .ROW_W          (ROW_W),
        .COL_W          (COL_W)
    ) u_stat (
        .clk            (clk),
        .perf_clk       (perf_clk),
        .ecc_clk        (ecc_clk),
        .rst            (rst),
        .reg_addr       (reg_addr),
        .reg_wr         (wr_ok),
        .reg_wdata      (reg_wdata),
        .reg_wmask      (wmask),
        .dec_rw         (stat_dec_rw),
        .dec_ro         (stat_dec_ro),
        .rdata          (stat_rdata),
        .perf_clear     (perf_clear),
        .ce_clear       (ce_clear),
        .ue_clear       (ue_clear),
        .poison_clear   (poison_clear),
        .ev_rd_data     (ev_rd_data),
        .ev_wr_data     (ev_wr_data),
        .ev_row_hit     (ev_row_hit),
        .ev_row_miss    (ev_row_miss),
        .ev_refresh     (ev_refresh),
        .ecc_ev_cerr    (ecc_ev_cerr),
        .ecc_ev_uerr    (ecc_ev_uerr),
        .ecc_ev_bank    (ecc_ev_bank),
        .ecc_ev_row     (ecc_ev_row),
        .ecc_ev_col     (ecc_ev_col),
        .ecc_ev_syndrome(ecc_ev_syndrome),
        .wb_poison_ev   (wb_poison_ev)
    );

    // ------------------------------------------------------------------ interrupts
    wire train_done_st;
    wire ctrlupd_err_st;

    fl_regs_irq #(
        .NUM_RANKS(NUM_RANKS)
    ) u_irq (
        .clk            (clk),
        .rst            (rst),
        .reg_addr       (reg_addr),
        .reg_wr         (wr_ok),
        .reg_wdata      (reg_wdata),
        .reg_wmask      (wmask),
        .dec_rw         (irq_dec_rw),
        .dec_ro         (irq_dec_ro),
        .rdata          (irq_rdata),
        .ce_clear       (ce_clear),
        .ue_clear       (ue_clear),
        .poison_clear   (poison_clear),
        .ecc_ev_cerr    (ecc_ev_cerr),
        .ecc_ev_uerr    (ecc_ev_uerr),
        .wb_poison_ev   (wb_poison_ev),
        .init_done      (init_done),
        .train_done     (train_done),
        .train_pass     (train_pass),
        .map_refused    (map_refused),
        .timing_applied (apply_ok && !init_req && !freq_load),
        .timing_err     (apply_err),
        .apb_err        ((acc && refuse) || ref_fgr_err),
        .init_seq_err   (init_seq_err),
        .init_phy_lost  (init_phy_lost),
        .ctrlupd_err    (ctrlupd_err),
        .ev_freq_done   (ev_freq_done),
        .ev_freq_refused(ev_freq_refused),
        .ev_freq_timeout(ev_freq_timeout),
        .train_done_st  (train_done_st),
        .ctrlupd_err_st (ctrlupd_err_st),
        .irq            (irq)
    );

    // ------------------------------------------------------------------ read mux and answer
    reg  [31:0] rdata;
    wire [1:0]  train_pass2;
    generate
        if (NUM_RANKS > 1) begin : g_tp_two
            assign train_pass2 = train_pass[1:0];
        end else begin : g_tp_one
            assign train_pass2 = {1'b0, train_pass[0]};
        end
    endgenerate
    // STATUS.ports_open: the ports pass requests on (the top level's port enable is the same
    // AND of ctrl_en and init_ready).
    wire        ports_open = cfg_ctrl_en && init_ready;
    wire [31:0] status = {10'd0, ports_open, init_mrs_busy, ctrlupd_err_st, init_phy_lost,
                          init_seq_err, map_err,
                          (NUM_RANKS > 1) ? {1'b0, pwr_state[NUM_RANKS*3-1 -: 3]} : 4'd0,
                          1'b0, pwr_state[2:0],
                          1'b0, apply_pend, sched_table,
                          train_pass2, train_done_st, init_done};
    wire [31:0] ref_status = {{(32 - NUM_RANKS * 4){1'b0}}, ref_pending};

    always @* begin
        case (reg_addr)
            A_ID:         rdata = 32'h464C_4452;
            A_HW_CFG:     rdata = HW_CFG;
            A_STATUS:     rdata = status;
            A_REF_STATUS: rdata = ref_status;
            default: begin
                if (ctrl_dec_rw) begin
                    rdata = ctrl_rdata;
                end else if (irq_dec_rw || irq_dec_ro) begin
                    rdata = irq_rdata;
                end else if (map_dec_rw) begin
                    rdata = map_rdata;
                end else if (tm_dec_rw || tm_dec_ro) begin
                    rdata = tm_rdata;
                end else if (fsp_hit) begin
                    rdata = fsp_rdata;
                end else if (stat_dec_rw || stat_dec_ro) begin
                    rdata = stat_rdata;
                end else if (bw_dec_rw || bw_dec_ro) begin
                    rdata = bw_rdata;
                end else begin
                    rdata = 32'd0;
                end
            end
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            rsp_valid_reg <= 1'b0;
        end else begin
            rsp_valid_reg <= acc;
        end
    end

    always @(posedge cfg_clk) begin
        if (acc) begin
            rsp_rdata_reg  <= (refuse || reg_write) ? 32'd0 : rdata;
            rsp_slverr_reg <= refuse;
        end
    end

    // ------------------------------------------------------------------ configuration outputs
    // After a frequency change load, the post-apply list is the new set's FSP_SEQ list.
    assign cfg_fgr_mode   = fgr_active_reg;
    assign cfg_apply_seq  = freq_list ? fsp_seq : apply_seq_words;
    assign cfg_apply_len  = freq_list ? fsp_len : apply_len;
    assign cfg_apply_done = apply_pulse_reg;

    // ------------------------------------------------------------------ parameter checks
    initial begin
        if (MAP_W > 31 || LADDR_W < MAP_W) begin
            $error("fl_regs: MAP_W must be at most 31 and not above LADDR_W (%m)");
            $finish;
        end
    end

endmodule
