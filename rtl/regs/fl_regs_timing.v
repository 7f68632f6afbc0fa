// fl_regs_timing: timing set of the register file: the shadow set written by software, the
// active set that drives the controller (cfg_timing), their check and the apply.
// The active set is loaded from the shadow set on init_req (CTRL.init_start before
// initialization) and, after apply_req (CTRL.timing_apply), in the first cycle in which every
// rank is in self-refresh (apply_pend until then). A shadow set outside the limits of the
// register map ("Timing set") or a post-apply list with an op other than MRS, ZQCL, WAIT or END
// is refused there: apply_err instead of apply_ok, active set unchanged.
// Two timing sets (frequency change, fl_power_freq): set 0 is the shadow set of this block, set
// 1 (T1_SET) comes from fl_regs_fsp. The check and every load take the set src_sel names (the
// active set, the target while a change is busy); freq_load loads it like an apply, and
// apply_hold defers a pending CTRL.timing_apply while the check follows another set.
// Latency: the check is registered; a write is visible in the read word in the next cycle; an
// apply takes effect at the end of its cycle; the read word of the access (T_SHADOW, T_ACTIVE)
// is combinational. Handshakes: none.
`include "fl_defs.vh"

module fl_regs_timing #(
    parameter integer DEVICE_X16 = 0
) (
    input  wire                clk,             // check and pending apply
    input  wire                set_clk,         // both sets: runs with accesses and applies
    input  wire                rst,
    // ---------------------------------------------------------------- register access
    /* verilator lint_off UNUSEDSIGNAL */
    // Word address: fl_regs refuses unaligned accesses, bits 1:0 are not decoded here.
    input  wire [        11:0] reg_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                reg_wr,          // accepted write at reg_addr
    input  wire [        15:0] reg_wdata,
    input  wire [        15:0] reg_wmask,       // byte strobes as a bit mask
    output wire                dec_rw,          // reg_addr is a T_SHADOW register
    output wire                dec_ro,          // reg_addr is a T_ACTIVE register
    output wire [        31:0] rdata,
    input  wire                apply_req,       // pulse: CTRL.timing_apply written
    input  wire                init_req,        // pulse: CTRL.init_start before init
    input  wire                all_sr,          // every rank in self-refresh
    // ---------------------------------------------------------------- second set (fl_regs_fsp)
    input  wire [`FL_TM_W-1:0] set1_timing,     // timing set 1
    input  wire                src_sel,         // set checked and loaded: 0 shadow, 1 set 1
    input  wire                freq_load,       // pulse: load the checked set (frequency change)
    input  wire                apply_hold,      // no CTRL.timing_apply load in this cycle
    output wire [`FL_TM_W-1:0] tm_reset,        // reset values of the set (constant)
    // ---------------------------------------------------------------- post-apply list (checked)
    // Only the op and MR-number bit 3 of each entry are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       255:0] apply_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [         3:0] apply_len,       // entries run, at most 8
    // ---------------------------------------------------------------- outputs
    output wire [`FL_TM_W-1:0] cfg_timing,      // active set
    output wire                apply_pend,      // STATUS.timing_apply pending
    output wire                apply_ok,        // pulse: active set loaded
    output wire                apply_err,       // pulse: apply refused
    output wire                set_bad          // the checked set is refused (registered)
);

    localparam [5:0] TM_LAST = `FL_TM_NUM - 1;
    localparam [11:0] A_T_SHADOW = 12'h100;  // 32 words
    localparam [11:0] A_T_ACTIVE = 12'h180;  // 32 words
    localparam [11:0] A_T_SHADOW_HI = 12'h300;  // 16 words: timing fields 32..47
    localparam [11:0] A_T_ACTIVE_HI = 12'h340;  // 16 words

    // ------------------------------------------------------------------ decode
    wire       in_shadow_lo = reg_addr[11:7] == A_T_SHADOW[11:7];
    wire       in_active_lo = reg_addr[11:7] == A_T_ACTIVE[11:7];
    wire       in_shadow_hi = reg_addr[11:6] == A_T_SHADOW_HI[11:6];
    wire       in_active_hi = reg_addr[11:6] == A_T_ACTIVE_HI[11:6];
    wire       in_shadow    = in_shadow_lo || in_shadow_hi;
    wire       in_active    = in_active_lo || in_active_hi;
    wire       tm_wr        = reg_wr && in_shadow;
    // Timing field index: 0..31 in the low windows, 32..47 in the high ones.
    wire [5:0] tm_idx       = (in_shadow_hi || in_active_hi) ? {2'b10, reg_addr[5:2]}
                                                             : {1'b0, reg_addr[6:2]};
    assign dec_rw = in_shadow;
    assign dec_ro = in_active;

    reg [15:0] set0_reg[0:`FL_TM_NUM-1];
    // The set the check and the loads see: set 0 (the shadow registers) or set 1.
    wire [15:0] shadow_reg[0:`FL_TM_NUM-1];
    reg [15:0] active_reg[0:`FL_TM_NUM-1];
    reg        apply_pend_reg;

    // DDR4-3200 timing set, 8 Gb x8 (x16 where DEVICE_X16): see doc/registers.rst.
    function [`FL_TM_FW-1:0] timing_reset;
        input integer idx;
        begin
            case (idx)
                `FL_T_RCD:        timing_reset = 16'd22;
                `FL_T_RP:         timing_reset = 16'd22;
                `FL_T_RAS:        timing_reset = 16'd52;
                `FL_T_RC:         timing_reset = 16'd74;
                `FL_T_CCD_S:      timing_reset = 16'd4;
                `FL_T_CCD_L:      timing_reset = 16'd8;
                `FL_T_RRD_S:      timing_reset = (DEVICE_X16 != 0) ? 16'd9 : 16'd4;
                `FL_T_RRD_L:      timing_reset = (DEVICE_X16 != 0) ? 16'd11 : 16'd8;
                `FL_T_FAW:        timing_reset = (DEVICE_X16 != 0) ? 16'd48 : 16'd34;
                `FL_T_WTR_S:      timing_reset = 16'd4;
                `FL_T_WTR_L:      timing_reset = 16'd12;
                `FL_T_RTP:        timing_reset = 16'd12;
                `FL_T_WR:         timing_reset = 16'd24;
                `FL_T_RTW:        timing_reset = 16'd12;
                `FL_T_RTRS:       timing_reset = 16'd2;
                `FL_T_MOD:        timing_reset = 16'd24;
                `FL_T_MRD:        timing_reset = 16'd8;
                `FL_T_RFC:        timing_reset = 16'd560;
                `FL_T_REFI:       timing_reset = 16'd12480;
                `FL_T_XS:         timing_reset = 16'd576;
                `FL_T_XP:         timing_reset = 16'd10;
                `FL_T_CKE:        timing_reset = 16'd8;
                `FL_T_CKESR:      timing_reset = 16'd9;
                `FL_T_ZQCS:       timing_reset = 16'd128;
                `FL_T_ZQCL:       timing_reset = 16'd512;
                `FL_T_CL:         timing_reset = 16'd22;
                `FL_T_CWL:        timing_reset = 16'd16;
                `FL_T_PHY_WRLAT:  timing_reset = 16'd16;
                `FL_T_RDDATA_EN:  timing_reset = 16'd18;
                `FL_T_PHY_RDLAT:  timing_reset = 16'd8;
                `FL_T_XPR:        timing_reset = 16'd576;
                `FL_T_XSDLL:      timing_reset = 16'd1024;
                `FL_T_ZQINIT:     timing_reset = 16'd1024;
                `FL_T_DLLK:       timing_reset = 16'd1024;
                `FL_T_CKSRE:      timing_reset = 16'd16;
                `FL_T_CKSRX:      timing_reset = 16'd16;
                `FL_T_PHY_WRDATA: timing_reset = 16'd0;
                `FL_T_RFC2:       timing_reset = 16'd416;
                `FL_T_RFC4:       timing_reset = 16'd256;
                default:          timing_reset = 16'd0;
            endcase
        end
    endfunction

    // ------------------------------------------------------------------ check
    // A shadow set is refused at apply unless the datapath and every counter honour it:
    // - DFI latencies inside the datapath limits of fl_defs.vh, read return within the
    //   read-tag FIFO (trddata_en + tphy_rdlat);
    // - no zero tCCD_S, tCCD_L (column spacing), tRFC, tRFC2, tRFC4, tREFI (refresh interval);
    // - every field the timing checker counts at most FIELD_MAX nCK (FL_TM_CHK_MAX): its
    //   counters are sized from that limit, so the sums it forms (CWL + BL/2 + tWR + tRP) stay
    //   exact;
    // - every entry of the post-apply list is END, MRS to MR0..MR7, ZQCL or WAIT.
    // The check is registered: the shadow set and the list change only by APB writes, one
    // access at a time, never in the cycle of the apply. A change of src_sel (and of the list
    // fl_regs shows with it) is followed by two cycles of apply_hold, and the sequencer reads
    // the check two cycles after it selects the target; writes to either set are refused
    // while a change is busy, so the check of the target holds until its load.
    localparam [15:0] FIELD_MAX = `FL_TM_CHK_MAX;
    localparam [15:0] WRLAT_MIN = `FL_PHY_WRLAT_MIN;
    localparam [15:0] WRLAT_MAX = `FL_PHY_WRLAT_MAX;
    localparam [15:0] WRDATA_MAX = `FL_PHY_WRDATA_MAX;
    localparam [15:0] CWL_MIN = `FL_CWL_MIN;
    localparam [15:0] CWL_MAX = `FL_CWL_MAX;
    localparam [15:0] RDDATA_EN_MAX = `FL_RDDATA_EN_MAX;
    localparam [16:0] RD_LAT_MAX = `FL_RD_LAT_MAX;
    localparam integer BANK_FIELDS = `FL_T_XSDLL + 1;  // fields 0 .. 31, 37, 38 feed the checker
    wire [16:0] rd_lat_sum = {1'b0, shadow_reg[`FL_T_RDDATA_EN]}
                             + {1'b0, shadow_reg[`FL_T_PHY_RDLAT]};
    wire        dfi_bad    = shadow_reg[`FL_T_PHY_WRLAT] < WRLAT_MIN
                             || shadow_reg[`FL_T_PHY_WRLAT] > WRLAT_MAX
                             || shadow_reg[`FL_T_PHY_WRDATA] > WRDATA_MAX
                             || shadow_reg[`FL_T_CWL] < CWL_MIN
                             || shadow_reg[`FL_T_CWL] > CWL_MAX
                             || shadow_reg[`FL_T_RDDATA_EN] > RDDATA_EN_MAX
                             || rd_lat_sum > RD_LAT_MAX;
    wire        zero_bad   = shadow_reg[`FL_T_CCD_S] == 16'd0
                             || shadow_reg[`FL_T_CCD_L] == 16'd0
                             || shadow_reg[`FL_T_RFC] == 16'd0
                             || shadow_reg[`FL_T_RFC2] == 16'd0
                             || shadow_reg[`FL_T_RFC4] == 16'd0
                             || shadow_reg[`FL_T_REFI] == 16'd0;
    reg         range_bad;
    always @* begin : p_range
        integer k;
        range_bad = 1'b0;
        for (k = 0; k < BANK_FIELDS; k = k + 1) begin
            if (k != `FL_T_REFI && k != `FL_T_XPR && shadow_reg[k] > FIELD_MAX) begin
                range_bad = 1'b1;
            end
        end
        // The fine-granularity tRFC fields feed the checker too.
        if (shadow_reg[`FL_T_RFC2] > FIELD_MAX || shadow_reg[`FL_T_RFC4] > FIELD_MAX) begin
            range_bad = 1'b1;
        end
    end
    // Post-apply list entries: op [31:28], MR number [27:24] (bit 27 set: no DDR4 register).
    localparam [3:0] OP_END = 4'h0;
    localparam [3:0] OP_MRS = 4'h5;
    localparam [3:0] OP_ZQCL = 4'h7;
    localparam [3:0] OP_WAIT = 4'hE;
    wire [7:0] entry_bad;
    genvar gl;
    generate
        for (gl = 0; gl < 8; gl = gl + 1) begin : g_list_check
            localparam [3:0] ENTRY_IDX = gl;
            wire [3:0] entry_op = apply_seq[gl*32+28+:4];
            wire       entry_ok = (entry_op == OP_END) || (entry_op == OP_ZQCL)
                                  || (entry_op == OP_WAIT)
                                  || (entry_op == OP_MRS && !apply_seq[gl*32+27]);
            assign entry_bad[gl] = (ENTRY_IDX < apply_len) && !entry_ok;
        end
    endgenerate
    wire        list_bad = |entry_bad;
    reg         shadow_bad_reg;
    always @(posedge clk) begin
        if (rst) begin
            shadow_bad_reg <= 1'b0;
        end else begin
            shadow_bad_reg <= dfi_bad || zero_bad || range_bad || list_bad;
        end
    end
    wire apply_now = apply_pend_reg && all_sr && !apply_hold;
    wire do_apply = init_req || apply_now || freq_load;
    assign apply_ok  = do_apply && !shadow_bad_reg;
    assign apply_err = do_apply && shadow_bad_reg;

    always @(posedge clk) begin
        if (rst) begin
            apply_pend_reg <= 1'b0;
        end else if (apply_req) begin
            apply_pend_reg <= 1'b1;
        end else if (apply_now) begin
            apply_pend_reg <= 1'b0;
        end
    end

    genvar gt;
    generate
        for (gt = 0; gt < `FL_TM_NUM; gt = gt + 1) begin : g_timing
            always @(posedge set_clk) begin
                if (rst) begin
                    set0_reg[gt] <= timing_reset(gt);
                end else if (tm_wr && tm_idx == gt) begin
                    set0_reg[gt] <= (set0_reg[gt] & ~reg_wmask) | (reg_wdata & reg_wmask);
                end
            end

            assign shadow_reg[gt] = src_sel ? set1_timing[`FL_TM(gt)] : set0_reg[gt];
            assign tm_reset[`FL_TM(gt)] = timing_reset(gt);

            always @(posedge set_clk) begin
                if (rst) begin
                    active_reg[gt] <= timing_reset(gt);
                end else if (apply_ok) begin
                    active_reg[gt] <= shadow_reg[gt];
                end
            end

            assign cfg_timing[`FL_TM(gt)] = active_reg[gt];
        end
    endgenerate

    // Fields 48 .. 63 of the index do not exist (the decode never forms them).
    wire [15:0] tm_shadow_word = (tm_idx <= TM_LAST) ? set0_reg[tm_idx] : 16'd0;
    wire [15:0] tm_active_word = (tm_idx <= TM_LAST) ? active_reg[tm_idx] : 16'd0;
    assign rdata = {16'd0, in_shadow ? tm_shadow_word : (in_active ? tm_active_word : 16'd0)};
    assign apply_pend     = apply_pend_reg;
    assign set_bad        = shadow_bad_reg;

endmodule
