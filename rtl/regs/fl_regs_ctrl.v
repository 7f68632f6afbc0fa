// fl_regs_ctrl: control registers of the register file (doc/registers.rst): CTRL, SCHED, HIST,
// ARB, ARB_WEIGHT, REF, PWR0, PWR1, SCRUB, CTRLUPD, INIT_CTRL, CTRLUPD2, ODT_MAP, ROB_CAP0/1,
// URGENT_RSV, ECC_INJ, ECC_INJ_LO/HI and the INIT_SEQ and APPLY_SEQ lists, with the
// configuration outputs they drive (clamps on the outputs, the registers read as written).
// Every flop here is written only by an accepted APB write (reg_wr) or is a one-cycle pulse of
// one: fl_regs clocks this block through a clock gate that runs while an access is open and in
// the cycle of its answer (the pulses fall in that cycle).
// Latency: a write accepted in cycle t (reg_wr) changes the configuration outputs in t+1;
// init_start and ECC_INJ.arm pulse in t+1; the request outputs (init_req, apply_req,
// map_apply_req, inj_arm_req, ref_fgr_err) are decodes of the access in t. The read data of the
// decoded address is combinational (fl_regs registers its answer).
// Handshakes: none; fl_regs decodes the access and passes reg_wr only for an accepted write.
`include "fl_defs.vh"

module fl_regs_ctrl #(
    parameter integer NUM_PORTS = 6,
    parameter integer NREQ      = 7,
    parameter integer NUM_RANKS = 2,
    parameter integer DQ_W      = 64,
    parameter integer RDQ_DEPTH = 32,
    parameter integer WB_LINES  = 32,
    parameter integer ROB_DEPTH = 64,
    parameter integer PW_W      = 4
) (
    input  wire                           clk,
    input  wire                           rst,
    // ---------------------------------------------------------------- register access
    input  wire [                   11:0] reg_addr,
    input  wire                           reg_wr,             // accepted write at reg_addr
    input  wire [                   31:0] reg_wdata,
    input  wire [                   31:0] reg_wmask,          // byte strobes as a bit mask
    input  wire                           init_done,
    input  wire                           inj_done_st,        // ECC_INJ.done (fl_regs)
    output reg                            dec_rw,             // reg_addr is a register here
    output reg  [                   31:0] rdata,
    // ---------------------------------------------------------------- requests of the access
    output wire                           init_req,           // CTRL.init_start before init
    output wire                           apply_req,          // CTRL.timing_apply
    output wire                           map_apply_req,      // CTRL.map_apply
    output wire                           inj_arm_req,        // ECC_INJ.arm
    output wire                           ref_fgr_err,        // REF.fgr_mode reserved value
    output wire [          `FL_FGR_W-1:0] ref_fgr,            // REF.fgr_mode as stored
    // ---------------------------------------------------------------- configuration
    output wire                           cfg_ctrl_en,
    output wire                           cfg_init_start,     // pulse
    output wire                           cfg_train_en,
    output wire                           cfg_ecc_en,
    output wire                           cfg_ref_en,
    output wire                           cfg_zq_en,
    output wire                           cfg_ap_en,
    output wire                           cfg_cg_en,
    output wire                           cfg_pd_en,
    output wire                           cfg_sr_en,
    output wire                           cfg_sw_sr_req,
    output wire                           cfg_scrub_en,
    output wire [   `FL_SCHED_MODE_W-1:0] cfg_sched_mode,
    output wire [                    7:0] cfg_sched_age_limit,
    output wire                           cfg_sched_qos_en,
    output wire [                    3:0] cfg_sched_qos_level,
    output wire [                    7:0] cfg_wr_hi_wm,
    output wire [                    7:0] cfg_wr_lo_wm,
    output wire [                   15:0] cfg_hist_period,
    output wire [                    7:0] cfg_hist_hi_ratio,
    output wire [                    7:0] cfg_hist_lo_ratio,
    output wire                           cfg_arb_qos_en,
    output wire                           cfg_urgent_qos_en,
    output wire [                    3:0] cfg_urgent_qos,
    output wire [                    7:0] cfg_arb_age_limit,
    output wire [          NUM_PORTS-1:0] cfg_port_urgent,
    output wire [          NREQ*PW_W-1:0] cfg_arb_weight,
    output wire [                    3:0] cfg_ref_postpone_max,
    output wire [                   15:0] cfg_zq_interval,
    output wire [                   15:0] cfg_pd_idle,
    output wire [                   15:0] cfg_q_timeout,
    output wire [                   23:0] cfg_sr_idle,
    output wire [                    3:0] cfg_lp_wakeup,
    output wire [                   15:0] cfg_scrub_interval,
    output wire [                   15:0] cfg_ctrlupd_interval,
    output wire [                   15:0] cfg_ctrlupd_max,
    output wire [                    7:0] cfg_ctrlupd_timeout,
    output wire [NUM_RANKS*NUM_RANKS-1:0] cfg_odt_wr_map,
    output wire [NUM_RANKS*NUM_RANKS-1:0] cfg_odt_rd_map,
    output wire [               NREQ*8-1:0] cfg_rob_cap,
    output wire [                    7:0] cfg_urgent_rob_rsv,
    output wire [                    7:0] cfg_urgent_rdq_rsv,
    output wire                           cfg_inj_arm,        // pulse
    output wire [                   DQ_W-1:0] cfg_inj_data_mask,
    output wire [                    7:0] cfg_inj_ecc_mask,
    output wire [                  511:0] cfg_init_seq,
    output wire [                    3:0] cfg_init_len,
    output wire [                  255:0] apply_seq_words,    // APPLY_SEQ k at [32k +: 32]
    output wire [                    3:0] apply_len           // INIT_CTRL.apply_len, at most 8
);

    // ------------------------------------------------------------------ register offsets
    localparam [11:0] A_CTRL = 12'h008;
    localparam [11:0] A_SCHED = 12'h010;
    localparam [11:0] A_HIST = 12'h014;
    localparam [11:0] A_ARB = 12'h018;
    localparam [11:0] A_ARB_WEIGHT = 12'h01C;
    localparam [11:0] A_REF = 12'h02C;
    localparam [11:0] A_PWR0 = 12'h030;
    localparam [11:0] A_PWR1 = 12'h034;
    localparam [11:0] A_SCRUB = 12'h038;
    localparam [11:0] A_CTRLUPD = 12'h03C;
    localparam [11:0] A_INIT_CTRL = 12'h040;
    localparam [11:0] A_CTRLUPD2 = 12'h044;
    localparam [11:0] A_ODT_MAP = 12'h04C;
    localparam [11:0] A_ROB_CAP0 = 12'h050;
    localparam [11:0] A_ROB_CAP1 = 12'h054;
    localparam [11:0] A_URGENT_RSV = 12'h058;
    localparam [11:0] A_INIT_SEQ = 12'h080;  // 16 words
    localparam [11:0] A_APPLY_SEQ = 12'h0C0;  // 8 words
    localparam [11:0] A_ECC_INJ = 12'h200;
    localparam [11:0] A_INJ_LO = 12'h204;
    localparam [11:0] A_INJ_HI = 12'h208;

    // CTRL bits.
    localparam integer C_CTRL_EN = 0;
    localparam integer C_INIT = 1;
    localparam integer C_TRAIN = 2;
    localparam integer C_ECC = 3;
    localparam integer C_REF = 4;
    localparam integer C_ZQ = 5;
    localparam integer C_AP = 6;
    localparam integer C_CG = 7;
    localparam integer C_PD = 8;
    localparam integer C_SR = 9;
    localparam integer C_SW_SR = 10;
    localparam integer C_SCRUB = 11;
    localparam integer C_APPLY = 12;
    localparam integer C_MAP_APPLY = 13;
    localparam [31:0] CTRL_RESET = 32'h0000_0079;
    localparam [31:0] CTRL_MASK = 32'h0000_0FFD;  // RW bits (not init_start, the applies)

    // Reset values that depend on the configuration.
    localparam integer WM_HI_I = (WB_LINES * 3) / 4;
    localparam integer WM_LO_I = WB_LINES / 4;
    localparam [7:0] WM_HI = WM_HI_I[7:0];
    localparam [7:0] WM_LO = WM_LO_I[7:0];
    // {wr_lo_wm, wr_hi_wm, age_limit 0x80, qos_level 0xC, 0, qos_en 0, mode}
    localparam [31:0] SCHED_RESET = {WM_LO, WM_HI, 8'h80, 4'hC, 2'd0, `FL_SCHED_FRFCFS};
    localparam [31:0] HIST_RESET = 32'h080C_0100;
    localparam [31:0] ARB_RESET = 32'h0000_20F1;
    localparam [31:0] REF_RESET = 32'h0080_0008;
    localparam [31:0] PWR0_RESET = 32'h1000_0040;
    localparam [31:0] PWR1_RESET = 32'h0001_0000;
    localparam [31:0] SCRUB_RESET = 32'h0000_1000;
    localparam [31:0] CTRLUPD2_RESET = 32'h0040_0000;  // time-out 64 cycles, no forced update
    // ODT_MAP: write map of rank r in bits [4r +: 4], read map in [8 + 4r +: 4]; bit q of a
    // map is rank q's ODT. Reset: every rank for a write, the other rank for a read.
    localparam [31:0] ODT_MAP_MASK = odt_map_mask(0);
    localparam [31:0] ODT_MAP_RESET = odt_map_mask(1);
    // ROB_CAP0/1: requester k in byte k (ROB_CAP0 holds 0..3); bytes of absent requesters
    // read 0. Reset ROB_DEPTH/2 lines per requester.
    localparam integer ROB_HALF_I = ROB_DEPTH / 2;
    localparam [7:0] ROB_HALF = ROB_HALF_I[7:0];
    localparam [63:0] ROB_CAP_MASK = {{(64 - NREQ * 8) {1'b0}}, {(NREQ * 8) {1'b1}}};
    localparam [63:0] ROB_CAP_RESET = {8{ROB_HALF}} & ROB_CAP_MASK;
    localparam integer ROB_RSV_I = ROB_DEPTH / 8;
    localparam integer RDQ_RSV_I = RDQ_DEPTH / 8;
    localparam integer RDQ_HALF_I = RDQ_DEPTH / 2;
    localparam [7:0] RDQ_HALF = RDQ_HALF_I[7:0];
    localparam [7:0] ROB_DEPTH8 = ROB_DEPTH[7:0];
    localparam [31:0] URGENT_RSV_RESET = {16'd0, RDQ_RSV_I[7:0], ROB_RSV_I[7:0]};
    localparam [3:0] APPLY_MAX = 4'd8;

    // ODT_MAP implemented bits (reset_value = 0) or reset value (reset_value = 1).
    function [31:0] odt_map_mask;
        input integer reset_value;
        integer r;
        integer q;
        begin
            odt_map_mask = 32'd0;
            for (r = 0; r < NUM_RANKS; r = r + 1) begin
                for (q = 0; q < NUM_RANKS; q = q + 1) begin
                    odt_map_mask[4*r+q]   = 1'b1;
                    odt_map_mask[8+4*r+q] = (reset_value == 0) || (q != r);
                end
            end
        end
    endfunction

    // DDR4 power-up sequence: WAIT 200 us (reset low), RESET_HIGH + 500 us, CKE_HIGH (all
    // ranks), MR3, MR6 (tCCD_L 8), MR5 (data mask on), MR4, MR2 (CWL 16), MR1 (DLL on),
    // MR0 (CL 22, WR 24, DLL reset), ZQCL. Entry: {op, arg, value}.
    function [31:0] init_reset;
        input integer idx;
        begin
            case (idx)
                0:       init_reset = {4'hE, 4'h0, 24'd320000};
                1:       init_reset = {4'h1, 4'h0, 24'd800000};
                2:       init_reset = {4'h2, 4'h3, 24'd0};
                3:       init_reset = {4'h5, 4'd3, 24'h000000};
                4:       init_reset = {4'h5, 4'd6, 24'h001000};
                5:       init_reset = {4'h5, 4'd5, 24'h000400};
                6:       init_reset = {4'h5, 4'd4, 24'h000000};
                7:       init_reset = {4'h5, 4'd2, 24'h000028};
                8:       init_reset = {4'h5, 4'd1, 24'h000001};
                9:       init_reset = {4'h5, 4'd0, 24'h000D50};
                10:      init_reset = {4'h7, 4'h0, 24'd0};
                default: init_reset = 32'd0;
            endcase
        end
    endfunction

    // ------------------------------------------------------------------ storage
    reg  [31:0] ctrl_reg;
    reg  [31:0] sched_reg;
    reg  [31:0] hist_reg;
    reg  [31:0] arb_reg;
    reg  [31:0] arb_weight_reg;
    reg  [31:0] ref_reg;
    reg  [31:0] pwr0_reg;
    reg  [31:0] pwr1_reg;
    reg  [31:0] scrub_reg;
    reg  [31:0] ctrlupd_reg;
    reg  [31:0] init_ctrl_reg;
    reg  [31:0] ctrlupd2_reg;
    reg  [31:0] odt_map_reg;
    reg  [63:0] rob_cap_reg;
    reg  [31:0] urgent_rsv_reg;
    reg  [31:0] init_seq_reg [0:15];
    reg  [31:0] apply_seq_reg [0:7];
    reg  [31:0] inj_reg;
    reg  [31:0] inj_lo_reg;
    reg  [31:0] inj_hi_reg;
    reg         init_pulse_reg;
    reg         inj_pulse_reg;

    // ------------------------------------------------------------------ decode
    wire        in_seq   = reg_addr[11:6] == A_INIT_SEQ[11:6];
    wire        in_apply = reg_addr[11:5] == A_APPLY_SEQ[11:5];
    wire [3:0]  seq_idx  = reg_addr[5:2];

    always @* begin
        case (reg_addr)
            A_CTRL, A_SCHED, A_HIST, A_ARB, A_ARB_WEIGHT, A_REF, A_PWR0, A_PWR1, A_SCRUB,
            A_CTRLUPD, A_INIT_CTRL, A_ECC_INJ, A_INJ_LO, A_INJ_HI, A_CTRLUPD2, A_ODT_MAP,
            A_ROB_CAP0, A_ROB_CAP1, A_URGENT_RSV: dec_rw = 1'b1;
            default: dec_rw = in_seq || in_apply;
        endcase
    end

    // init_start loads the active set only before initialization: the sequencer ignores a
    // second start, and a load under traffic would change the timing of open commands.
    assign init_req      = reg_wr && reg_addr == A_CTRL && reg_wdata[C_INIT] && reg_wmask[0]
                           && !init_done;
    assign apply_req     = reg_wr && reg_addr == A_CTRL && reg_wdata[C_APPLY] && reg_wmask[8];
    assign map_apply_req = reg_wr && reg_addr == A_CTRL && reg_wdata[C_MAP_APPLY]
                           && reg_wmask[8];
    assign inj_arm_req   = reg_wr && reg_addr == A_ECC_INJ && reg_wdata[0] && reg_wmask[0];

    // REF.fgr_mode: a write of the reserved value sets IRQ_RAW.apb_err and leaves the field as
    // it was (the other fields of REF are written).
    localparam integer REF_FGR_LSB = 4;
    assign ref_fgr_err = reg_wr && reg_addr == A_REF && reg_wmask[0] &&
                         (reg_wdata[REF_FGR_LSB+:`FL_FGR_W] == `FL_FGR_RSVD);
    assign ref_fgr     = ref_reg[REF_FGR_LSB+:`FL_FGR_W];
    wire [31:0] ref_wmask = reg_wmask & ~({{(32 - `FL_FGR_W) {1'b0}}, {`FL_FGR_W{ref_fgr_err}}}
                                          << REF_FGR_LSB);

    // ------------------------------------------------------------------ RW registers
    always @(posedge clk) begin
        if (rst) begin
            ctrl_reg       <= CTRL_RESET;
            sched_reg      <= SCHED_RESET;
            hist_reg       <= HIST_RESET;
            arb_reg        <= ARB_RESET;
            arb_weight_reg <= 32'h1111_1111;
            ref_reg        <= REF_RESET;
            pwr0_reg       <= PWR0_RESET;
            pwr1_reg       <= PWR1_RESET;
            scrub_reg      <= SCRUB_RESET;
            ctrlupd_reg    <= 32'd0;
            init_ctrl_reg  <= 32'd11;
            ctrlupd2_reg   <= CTRLUPD2_RESET;
            odt_map_reg    <= ODT_MAP_RESET;
            rob_cap_reg    <= ROB_CAP_RESET;
            urgent_rsv_reg <= URGENT_RSV_RESET;
            inj_reg        <= 32'd0;
            inj_lo_reg     <= 32'd0;
            inj_hi_reg     <= 32'd0;
        end else if (reg_wr) begin
            case (reg_addr)
                A_CTRL:       ctrl_reg       <= (ctrl_reg & ~(reg_wmask & CTRL_MASK))
                                                | (reg_wdata & reg_wmask & CTRL_MASK);
                A_SCHED:      sched_reg      <= (sched_reg & ~reg_wmask) | (reg_wdata & reg_wmask);
                A_HIST:       hist_reg       <= (hist_reg & ~reg_wmask) | (reg_wdata & reg_wmask);
                A_ARB:        arb_reg        <= (arb_reg & ~reg_wmask) | (reg_wdata & reg_wmask);
                A_ARB_WEIGHT: arb_weight_reg <= (arb_weight_reg & ~reg_wmask)
                                                | (reg_wdata & reg_wmask);
                A_REF:        ref_reg        <= (ref_reg & ~ref_wmask) | (reg_wdata & ref_wmask);
                A_PWR0:       pwr0_reg       <= (pwr0_reg & ~reg_wmask) | (reg_wdata & reg_wmask);
                A_PWR1:       pwr1_reg       <= (pwr1_reg & ~reg_wmask) | (reg_wdata & reg_wmask);
                A_SCRUB:      scrub_reg      <= (scrub_reg & ~reg_wmask) | (reg_wdata & reg_wmask);
                A_CTRLUPD:    ctrlupd_reg    <= (ctrlupd_reg & ~reg_wmask)
                                                | (reg_wdata & reg_wmask);
                A_INIT_CTRL:  init_ctrl_reg  <= (init_ctrl_reg & ~reg_wmask)
                                                | (reg_wdata & reg_wmask);
                A_CTRLUPD2:   ctrlupd2_reg   <= (ctrlupd2_reg & ~reg_wmask)
                                                | (reg_wdata & reg_wmask);
                A_ODT_MAP:    odt_map_reg    <= (odt_map_reg & ~(reg_wmask & ODT_MAP_MASK))
                                                | (reg_wdata & reg_wmask & ODT_MAP_MASK);
                A_ROB_CAP0:   rob_cap_reg[31:0] <= (rob_cap_reg[31:0] & ~(reg_wmask
                                                   & ROB_CAP_MASK[31:0])) | (reg_wdata
                                                   & reg_wmask & ROB_CAP_MASK[31:0]);
                A_ROB_CAP1:   rob_cap_reg[63:32] <= (rob_cap_reg[63:32] & ~(reg_wmask
                                                    & ROB_CAP_MASK[63:32])) | (reg_wdata
                                                    & reg_wmask & ROB_CAP_MASK[63:32]);
                A_URGENT_RSV: urgent_rsv_reg <= (urgent_rsv_reg & ~reg_wmask)
                                                | (reg_wdata & reg_wmask);
                A_ECC_INJ:    inj_reg        <= (inj_reg & ~reg_wmask) | (reg_wdata & reg_wmask);
                A_INJ_LO:     inj_lo_reg     <= (inj_lo_reg & ~reg_wmask) | (reg_wdata & reg_wmask);
                A_INJ_HI:     inj_hi_reg     <= (inj_hi_reg & ~reg_wmask) | (reg_wdata & reg_wmask);
                default:      ;
            endcase
        end
    end

    genvar gs;
    generate
        for (gs = 0; gs < 16; gs = gs + 1) begin : g_seq
            always @(posedge clk) begin
                if (rst) begin
                    init_seq_reg[gs] <= init_reset(gs);
                end else if (reg_wr && in_seq && seq_idx == gs) begin
                    init_seq_reg[gs] <= (init_seq_reg[gs] & ~reg_wmask) | (reg_wdata & reg_wmask);
                end
            end
            assign cfg_init_seq[gs*32+:32] = init_seq_reg[gs];
        end
        for (gs = 0; gs < 8; gs = gs + 1) begin : g_apply_seq
            always @(posedge clk) begin
                if (rst) begin
                    apply_seq_reg[gs] <= 32'd0;
                end else if (reg_wr && in_apply && seq_idx[2:0] == gs) begin
                    apply_seq_reg[gs] <= (apply_seq_reg[gs] & ~reg_wmask) | (reg_wdata & reg_wmask);
                end
            end
            assign apply_seq_words[gs*32+:32] = apply_seq_reg[gs];
        end
    endgenerate

    // Pulses: init_start one cycle after the write (the timing set is applied in the write
    // cycle, so the sequencer starts on the new set); ECC injection arm.
    always @(posedge clk) begin
        if (rst) begin
            init_pulse_reg <= 1'b0;
            inj_pulse_reg  <= 1'b0;
        end else begin
            init_pulse_reg <= init_req;
            inj_pulse_reg  <= inj_arm_req;
        end
    end

    // ------------------------------------------------------------------ read data
    always @* begin
        case (reg_addr)
            A_CTRL:       rdata = ctrl_reg;
            A_SCHED:      rdata = sched_reg;
            A_HIST:       rdata = hist_reg;
            A_ARB:        rdata = arb_reg;
            A_ARB_WEIGHT: rdata = arb_weight_reg;
            A_REF:        rdata = ref_reg;
            A_PWR0:       rdata = pwr0_reg;
            A_PWR1:       rdata = pwr1_reg;
            A_SCRUB:      rdata = scrub_reg;
            A_CTRLUPD:    rdata = ctrlupd_reg;
            A_INIT_CTRL:  rdata = init_ctrl_reg;
            A_CTRLUPD2:   rdata = {8'd0, ctrlupd2_reg[23:0]};
            A_ODT_MAP:    rdata = odt_map_reg;
            A_ROB_CAP0:   rdata = rob_cap_reg[31:0];
            A_ROB_CAP1:   rdata = rob_cap_reg[63:32];
            A_URGENT_RSV: rdata = {16'd0, urgent_rsv_reg[15:0]};
            A_ECC_INJ:    rdata = {15'd0, inj_done_st, inj_reg[15:8], 8'd0};
            A_INJ_LO:     rdata = inj_lo_reg;
            A_INJ_HI:     rdata = inj_hi_reg;
            default: begin
                if (in_seq) begin
                    rdata = init_seq_reg[seq_idx];
                end else if (in_apply) begin
                    rdata = apply_seq_reg[seq_idx[2:0]];
                end else begin
                    rdata = 32'd0;
                end
            end
        endcase
    end

    // ------------------------------------------------------------------ configuration outputs
    // ECC_INJ_LO/HI hold 64 mask bits; a 32-bit channel uses the low DQ_W of them.
    /* verilator lint_off UNUSEDSIGNAL */
    wire [63:0] inj_mask64 = {inj_hi_reg, inj_lo_reg};
    /* verilator lint_on UNUSEDSIGNAL */
    assign cfg_ctrl_en          = ctrl_reg[C_CTRL_EN];
    assign cfg_init_start       = init_pulse_reg;
    assign cfg_train_en         = ctrl_reg[C_TRAIN];
    assign cfg_ecc_en           = ctrl_reg[C_ECC];
    assign cfg_ref_en           = ctrl_reg[C_REF];
    assign cfg_zq_en            = ctrl_reg[C_ZQ];
    assign cfg_ap_en            = ctrl_reg[C_AP];
    assign cfg_cg_en            = ctrl_reg[C_CG];
    assign cfg_pd_en            = ctrl_reg[C_PD];
    assign cfg_sr_en            = ctrl_reg[C_SR];
    assign cfg_sw_sr_req        = ctrl_reg[C_SW_SR];
    assign cfg_scrub_en         = ctrl_reg[C_SCRUB];
    assign cfg_sched_mode       = sched_reg[1:0];
    assign cfg_sched_age_limit  = sched_reg[15:8];
    assign cfg_sched_qos_en     = sched_reg[2];
    assign cfg_sched_qos_level  = sched_reg[7:4];
    assign cfg_wr_hi_wm         = sched_reg[23:16];
    assign cfg_wr_lo_wm         = sched_reg[31:24];
    assign cfg_hist_period      = hist_reg[15:0];
    assign cfg_hist_hi_ratio    = hist_reg[23:16];
    assign cfg_hist_lo_ratio    = hist_reg[31:24];
    assign cfg_arb_qos_en       = arb_reg[0];
    assign cfg_urgent_qos_en    = arb_reg[1];
    assign cfg_urgent_qos       = arb_reg[7:4];
    assign cfg_arb_age_limit    = arb_reg[15:8];
    assign cfg_port_urgent      = arb_reg[16 +: NUM_PORTS];
    assign cfg_arb_weight       = arb_weight_reg[NREQ*PW_W-1:0];
    assign cfg_ref_postpone_max = (ref_reg[3:0] > 4'd8) ? 4'd8 : ref_reg[3:0];
    assign cfg_zq_interval      = ref_reg[31:16];
    assign cfg_pd_idle          = pwr0_reg[15:0];
    assign cfg_q_timeout        = pwr0_reg[31:16];
    assign cfg_sr_idle          = pwr1_reg[23:0];
    assign cfg_lp_wakeup        = pwr1_reg[27:24];
    assign cfg_scrub_interval   = scrub_reg[15:0];
    assign cfg_ctrlupd_interval = ctrlupd_reg[15:0];
    assign cfg_init_len         = init_ctrl_reg[3:0];
    assign apply_len            = (init_ctrl_reg[11:8] > APPLY_MAX) ? APPLY_MAX
                                                                    : init_ctrl_reg[11:8];
    // A zero time-out would end every handshake at once: it counts as one cycle.
    assign cfg_ctrlupd_max      = ctrlupd2_reg[15:0];
    assign cfg_ctrlupd_timeout  = (ctrlupd2_reg[23:16] == 8'd0) ? 8'd1 : ctrlupd2_reg[23:16];
    // Reservations above half the buffer count as half, so non-urgent reads always progress.
    assign cfg_urgent_rob_rsv   = (urgent_rsv_reg[7:0] > ROB_HALF) ? ROB_HALF
                                                                 : urgent_rsv_reg[7:0];
    assign cfg_urgent_rdq_rsv   = (urgent_rsv_reg[15:8] > RDQ_HALF) ? RDQ_HALF
                                                                  : urgent_rsv_reg[15:8];
    assign cfg_inj_arm          = inj_pulse_reg;
    assign cfg_inj_ecc_mask     = inj_reg[15:8];
    assign cfg_inj_data_mask    = inj_mask64[DQ_W-1:0];

    // ODT maps: rank r's entry of the register nibbles onto [r*NUM_RANKS +: NUM_RANKS].
    // ROB caps: 0 counts as 1 (a requester always gets a line), above ROB_DEPTH as ROB_DEPTH.
    genvar go;
    generate
        for (go = 0; go < NUM_RANKS; go = go + 1) begin : g_odt
            assign cfg_odt_wr_map[go*NUM_RANKS+:NUM_RANKS] = odt_map_reg[4*go+:NUM_RANKS];
            assign cfg_odt_rd_map[go*NUM_RANKS+:NUM_RANKS] = odt_map_reg[8+4*go+:NUM_RANKS];
        end
        for (go = 0; go < NREQ; go = go + 1) begin : g_rob_cap
            wire [7:0] cap_value = rob_cap_reg[8*go+:8];
            assign cfg_rob_cap[8*go+:8] = (cap_value == 8'd0) ? 8'd1
                                        : (cap_value > ROB_DEPTH8) ? ROB_DEPTH8 : cap_value;
        end
    endgenerate

    // ------------------------------------------------------------------ parameter checks
    initial begin
        if (NREQ * PW_W > 32 || NUM_PORTS > 8) begin
            $error("fl_regs_ctrl: at most 8 requesters fit ARB_WEIGHT and ARB (%m)");
            $finish;
        end
        if (ROB_DEPTH > 255 || RDQ_DEPTH > 255 || NUM_RANKS > 2) begin
            $error("fl_regs_ctrl: ROB_CAP, URGENT_RSV, ODT_MAP: depths below 256, 2 ranks (%m)");
            $finish;
        end
        if (DQ_W != 64 && DQ_W != 32) begin
            $error("fl_regs_ctrl: DQ_W must be 64 or 32 (%m)");
            $finish;
        end
    end

endmodule
