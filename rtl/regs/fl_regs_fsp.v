// fl_regs_fsp: registers of the second timing set and the frequency change (doc/registers.rst,
// "Frequency change"): T1_SET (timing set 1, reset equal to set 0's reset), the mode-register
// lists FSP_SEQ0 and FSP_SEQ1, FREQ_CTRL, FREQ_CFG and FREQ_STAT. Decoded from fl_regs' access:
// fsp_hit names an address of these registers (all of the RW type of the map), fsp_lock those
// that fl_regs refuses to write while a change is busy. The sequencer is fl_power_freq.
// Latency: a write is visible in the read word and at the outputs in the next cycle; freq_req
// is a one-cycle pulse in the cycle after the FREQ_CTRL write, freq_target valid with it.
// Handshakes: none; refused and timeout events (pulses) set their sticky FREQ_STAT bits, a
// write of 1 clears them, a new event wins over a same-cycle clear.
`include "fl_defs.vh"

module fl_regs_fsp (
    input  wire                clk,              // sticky status bits (events)
    input  wire                cfg_clk,          // storage: runs with every access
    input  wire                rst,
    // ---------------------------------------------------------------- register access
    input  wire [        11:0] reg_addr,
    input  wire [        31:0] reg_wdata,
    input  wire [        31:0] reg_wmask,        // byte strobes as a bit mask
    input  wire                reg_wr,           // write taken and not refused
    output wire                fsp_hit,          // reg_addr is a register of this block
    output wire                fsp_lock,         // reg_addr is written only while not busy
    output reg  [        31:0] fsp_rdata,
    // ---------------------------------------------------------------- timing set 1
    input  wire [`FL_TM_W-1:0] tm_reset,         // reset values of set 0 (constant)
    output wire [`FL_TM_W-1:0] set1_timing,
    // ---------------------------------------------------------------- lists
    input  wire                list_sel,         // set whose list is shown
    output wire [       255:0] fsp_seq,          // entry k at [32k +: 32]
    output wire [         3:0] fsp_len,          // entries run, at most 8
    // ---------------------------------------------------------------- change control
    output reg                 freq_req,         // pulse: FREQ_CTRL.req written
    output wire                freq_target,
    output wire [         4:0] cfg_freq0,        // dfi_frequency index of set 0
    output wire [         4:0] cfg_freq1,        // dfi_frequency index of set 1
    output wire [         7:0] cfg_freq_timeout, // units of 1,024 cycles, 0 = 256
    input  wire                freq_active,      // active set (fl_power_freq)
    input  wire                freq_busy,
    input  wire                ev_refused,       // pulse
    input  wire                ev_timeout        // pulse
);

    localparam [11:0] A_FREQ_CTRL = 12'h070;
    localparam [11:0] A_FREQ_CFG = 12'h074;
    localparam [11:0] A_FREQ_STAT = 12'h078;
    localparam [11:0] A_T1_SET = 12'h500;  // 32 words: fields 0 .. 31
    localparam [11:0] A_T1_SET_HI = 12'h580;  // 16 words: fields 32 .. 47
    localparam [11:0] A_FSP_SEQ = 12'h5C0;  // 8 words set 0, then 8 words set 1
    localparam [31:0] FREQ_CFG_RESET = 32'h1000_0100;
    localparam [31:0] FREQ_CFG_MASK = 32'hFFFF_1F1F;
    localparam [3:0] LEN_MAX = 4'd8;
    localparam [5:0] TM_LAST = `FL_TM_NUM - 1;
    localparam integer S_REFUSED = 2;
    localparam integer S_TIMEOUT = 3;

    reg  [15:0] set1_reg   [0:`FL_TM_NUM-1];
    reg  [31:0] seq_reg    [0:15];  // FSP_SEQ0 entries 0 .. 7, FSP_SEQ1 entries 8 .. 15
    reg  [31:0] cfg_reg;
    reg         target_reg;
    reg         refused_reg;
    reg         timeout_reg;

    // ------------------------------------------------------------------ decode
    wire        in_t1_lo = reg_addr[11:7] == A_T1_SET[11:7];
    wire        in_t1_hi = reg_addr[11:6] == A_T1_SET_HI[11:6];
    wire        in_seq = reg_addr[11:6] == A_FSP_SEQ[11:6];
    wire        in_ctrl = reg_addr == A_FREQ_CTRL;
    wire        in_cfg = reg_addr == A_FREQ_CFG;
    wire        in_stat = reg_addr == A_FREQ_STAT;
    wire [5:0]  t1_idx = in_t1_hi ? {2'b10, reg_addr[5:2]} : {1'b0, reg_addr[6:2]};
    wire [3:0]  seq_idx = reg_addr[5:2];
    assign fsp_hit  = in_t1_lo || in_t1_hi || in_seq || in_ctrl || in_cfg || in_stat;
    assign fsp_lock = in_t1_lo || in_t1_hi || in_seq || in_cfg;

    // ------------------------------------------------------------------ storage
    genvar gt;
    generate
        for (gt = 0; gt < `FL_TM_NUM; gt = gt + 1) begin : g_set1
            always @(posedge cfg_clk) begin
                if (rst) begin
                    set1_reg[gt] <= tm_reset[`FL_TM(gt)];
                end else if (reg_wr && (in_t1_lo || in_t1_hi) && t1_idx == gt) begin
                    set1_reg[gt] <= (set1_reg[gt] & ~reg_wmask[15:0])
                                    | (reg_wdata[15:0] & reg_wmask[15:0]);
                end
            end
            assign set1_timing[`FL_TM(gt)] = set1_reg[gt];
        end
        for (gt = 0; gt < 16; gt = gt + 1) begin : g_seq
            always @(posedge cfg_clk) begin
                if (rst) begin
                    seq_reg[gt] <= 32'd0;
                end else if (reg_wr && in_seq && seq_idx == gt) begin
                    seq_reg[gt] <= (seq_reg[gt] & ~reg_wmask) | (reg_wdata & reg_wmask);
                end
            end
        end
        for (gt = 0; gt < 8; gt = gt + 1) begin : g_list
            assign fsp_seq[gt*32+:32] = list_sel ? seq_reg[8+gt] : seq_reg[gt];
        end
    endgenerate

    always @(posedge cfg_clk) begin
        if (rst) begin
            cfg_reg    <= FREQ_CFG_RESET;
            target_reg <= 1'b0;
        end else if (reg_wr && in_cfg) begin
            cfg_reg <= (cfg_reg & ~(reg_wmask & FREQ_CFG_MASK))
                       | (reg_wdata & reg_wmask & FREQ_CFG_MASK);
        end else if (reg_wr && in_ctrl && reg_wmask[1]) begin
            target_reg <= reg_wdata[1];
        end
    end

    // Request pulse with the target written by the same access.
    always @(posedge cfg_clk) begin
        if (rst) begin
            freq_req <= 1'b0;
        end else begin
            freq_req <= reg_wr && in_ctrl && reg_wdata[0] && reg_wmask[0];
        end
    end

    // Sticky status bits: an event wins over a same-cycle write of 1.
    wire stat_w1c = reg_wr && in_stat && reg_wmask[0];
    always @(posedge clk) begin
        if (rst) begin
            refused_reg <= 1'b0;
            timeout_reg <= 1'b0;
        end else begin
            refused_reg <= ev_refused || (refused_reg && !(stat_w1c && reg_wdata[S_REFUSED]));
            timeout_reg <= ev_timeout || (timeout_reg && !(stat_w1c && reg_wdata[S_TIMEOUT]));
        end
    end

    // ------------------------------------------------------------------ read word
    always @* begin
        fsp_rdata = 32'd0;
        if (in_ctrl) begin
            fsp_rdata = {30'd0, target_reg, 1'b0};
        end else if (in_cfg) begin
            fsp_rdata = cfg_reg;
        end else if (in_stat) begin
            fsp_rdata = {28'd0, timeout_reg, refused_reg, freq_busy, freq_active};
        end else if (in_seq) begin
            fsp_rdata = seq_reg[seq_idx];
        end else if ((in_t1_lo || in_t1_hi) && t1_idx <= TM_LAST) begin
            fsp_rdata = {16'd0, set1_reg[t1_idx]};
        end
    end

    // ------------------------------------------------------------------ outputs
    wire [3:0] len_sel = list_sel ? cfg_reg[23:20] : cfg_reg[19:16];
    assign fsp_len          = (len_sel > LEN_MAX) ? LEN_MAX : len_sel;
    assign freq_target      = target_reg;
    assign cfg_freq0        = cfg_reg[4:0];
    assign cfg_freq1        = cfg_reg[12:8];
    assign cfg_freq_timeout = cfg_reg[31:24];

endmodule
