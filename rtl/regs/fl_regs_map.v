// fl_regs_map: address-map registers of the register file: a shadow set (MAP0, MAP1,
// MAP_LIMIT, MAP2) written by software, an active set that drives the address mappers, the
// decode limit and the scrubber, and the check of the shadow set as a whole.
// The shadow set is a legal map when the widths are in range (row 1..ROW_W, column 4..COL_W
// bits), the rank, bank-group, bank, row and column fields neither overlap nor leave the low
// RANK_BITS + BG_W + BA_W + row + column - 3 bits (so the fields tile them: a bijection), the
// bank-group XOR bits lie inside the row field, and MAP_LIMIT is a multiple of 4 KiB of address
// space and at most the mapped size (no line above it could alias onto a lower one).
// Apply: map_apply_req (CTRL.map_apply) or init_req (CTRL.init_start before initialization)
// copies the shadow set into the active set when it is legal and, for map_apply after
// initialization, the controller is idle (map_idle: no request in a port, queue, buffer or
// the ROB). Otherwise the apply is refused: map_refused pulses, map_err stays high until an
// apply succeeds. map_err is also high while the shadow set is not legal.
// Latency: the legality check is registered (the shadow set changes only by an APB write, one
// access at a time, never in the cycle of an apply); an apply takes effect at the end of its
// cycle. The block decodes its offsets (dec_rw) and returns the read word of the access
// (combinational). Handshakes: none.
module fl_regs_map #(
    parameter integer LADDR_W   = 34,
    parameter integer MAP_W     = 28,
    parameter integer RANK_BITS = 1,
    parameter integer BG_W      = 2,
    parameter integer BA_W      = 2,
    parameter integer ROW_W     = 16,
    parameter integer COL_W     = 10,
    parameter integer DQ_W      = 64,
    parameter integer POS_W     = 5
) (
    input  wire                 clk,
    input  wire                 rst,
    // ---------------------------------------------------------------- register access
    input  wire [         11:0] reg_addr,
    input  wire                 reg_wr,             // accepted write at reg_addr
    input  wire [         31:0] reg_wdata,
    input  wire [         31:0] reg_wmask,          // byte strobes as a bit mask
    input  wire                 map_apply_req,      // pulse: CTRL.map_apply written
    input  wire                 init_req,           // pulse: CTRL.init_start before init
    input  wire                 init_done,
    input  wire                 map_idle,           // nothing outstanding in the controller
    output wire                 dec_rw,             // reg_addr is a register here
    output reg  [         31:0] rdata,
    output wire                 map_err,            // STATUS.map_err
    output wire                 map_refused,        // pulse: IRQ_RAW.map_err
    // ---------------------------------------------------------------- active map
    output wire [  LADDR_W-1:0] cfg_map_limit,
    output wire [    POS_W-1:0] cfg_map_rank_pos,
    output wire [    POS_W-1:0] cfg_map_bg_pos,
    output wire [    POS_W-1:0] cfg_map_ba_pos,
    output wire [    POS_W-1:0] cfg_map_row_pos,
    output wire [    POS_W-1:0] cfg_map_col_pos,
    output wire                 cfg_map_bg_xor_en,
    output wire [    POS_W-1:0] cfg_map_bg_xor_pos,
    output wire [          4:0] cfg_map_row_w,      // row address bits used
    output wire [          3:0] cfg_map_col_w       // column address bits used
);

    // MAP0, MAP1, MAP_LIMIT, MAP2 at their offsets write the shadow set and read the active
    // set; the window at 0x060 reads and writes the shadow set.
    localparam [11:0] A_MAP0 = 12'h020;
    localparam [11:0] A_MAP1 = 12'h024;
    localparam [11:0] A_MAP_LIMIT = 12'h028;
    localparam [11:0] A_MAP2 = 12'h048;
    localparam [11:0] A_MAP_SH = 12'h060;  // 4 words: shadow MAP0, MAP1, MAP_LIMIT, MAP2
    localparam integer NREG = 4;
    localparam integer R_MAP0 = 0;
    localparam integer R_MAP1 = 1;
    localparam integer R_LIMIT = 2;
    localparam integer R_MAP2 = 3;
    localparam integer COLF_W = COL_W - 3;
    localparam integer LINE_BITS = (DQ_W == 64) ? 6 : 5;  // log2 of the line size in bytes
    localparam integer GRAN_BITS = 12 - LINE_BITS;  // lines per 4 KiB, as a power of two
    localparam [31:0] GRAN_MASK = (32'd1 << GRAN_BITS) - 32'd1;
    localparam integer FIXED_W = RANK_BITS + BG_W + BA_W;  // field widths fixed by synthesis
    localparam [5:0] FIXED_W6 = FIXED_W[5:0];
    localparam [4:0] ROW_MAX = ROW_W[4:0];
    localparam [3:0] COL_MAX = COL_W[3:0];
    localparam [3:0] COL_MIN = 4'd4;
    localparam [5:0] BG_W6 = BG_W[5:0];
    localparam [5:0] BA_W6 = BA_W[5:0];
    localparam [5:0] RANK_W6 = RANK_BITS[5:0];

    // Reset values: the default map of the register map document.
    localparam integer POS_COL_I = BG_W;
    localparam integer POS_BA_I = BG_W + COLF_W;
    localparam integer POS_RANK_I = BG_W + COLF_W + BA_W;
    localparam integer POS_ROW_I = BG_W + COLF_W + BA_W + RANK_BITS;
    localparam [4:0] POS_BG = 5'd0;
    localparam [4:0] POS_COL = POS_COL_I[4:0];
    localparam [4:0] POS_BA = POS_BA_I[4:0];
    // One rank: the rank field has no bits and its position resets to 0.
    localparam [4:0] POS_RANK = (RANK_BITS > 0) ? POS_RANK_I[4:0] : 5'd0;
    localparam [4:0] POS_ROW = POS_ROW_I[4:0];
    localparam [31:0] MAP0_RESET = {3'd0, POS_ROW, 3'd0, POS_BA, 3'd0, POS_BG, 3'd0, POS_RANK};
    localparam [31:0] MAP1_RESET = {11'd0, 5'd0, 7'd0, 1'b1, 3'd0, POS_COL};
    localparam [31:0] LIMIT_RESET = 32'd1 << MAP_W;
    localparam [31:0] MAP2_RESET = {20'd0, COL_MAX, 3'd0, ROW_MAX};

    initial begin
        if (MAP_W > 31 || LADDR_W < MAP_W || MAP_W != FIXED_W + ROW_W + COLF_W) begin
            $error("fl_regs_map: MAP_W must be the field widths' sum, at most 31 (%m)");
            $finish;
        end
        if (ROW_W > 18 || COL_W > 15 || COL_W < 4 || POS_W != 5) begin
            $error("fl_regs_map: ROW_W <= 18, COL_W 4..15 and POS_W 5 fit MAP2 (%m)");
            $finish;
        end
        if (DQ_W != 64 && DQ_W != 32) begin
            $error("fl_regs_map: DQ_W must be 64 or 32 (%m)");
            $finish;
        end
    end

    function [31:0] reg_reset;
        input integer idx;
        begin
            case (idx)
                R_MAP0:  reg_reset = MAP0_RESET;
                R_MAP1:  reg_reset = MAP1_RESET;
                R_LIMIT: reg_reset = LIMIT_RESET;
                default: reg_reset = MAP2_RESET;
            endcase
        end
    endfunction

    // ------------------------------------------------------------------ decode
    wire       in_map_sh  = reg_addr[11:4] == A_MAP_SH[11:4];
    wire       map_legacy = (reg_addr == A_MAP0) || (reg_addr == A_MAP1)
                            || (reg_addr == A_MAP_LIMIT) || (reg_addr == A_MAP2);
    wire       map_wr     = reg_wr && (map_legacy || in_map_sh);
    reg  [1:0] map_sel;     // 0 MAP0, 1 MAP1, 2 MAP_LIMIT, 3 MAP2
    always @* begin
        case (reg_addr)
            A_MAP0:      map_sel = 2'd0;
            A_MAP1:      map_sel = 2'd1;
            A_MAP_LIMIT: map_sel = 2'd2;
            A_MAP2:      map_sel = 2'd3;
            default:     map_sel = reg_addr[3:2];
        endcase
    end
    assign dec_rw = map_legacy || in_map_sh;

    // ------------------------------------------------------------------ storage
    reg [31:0] shadow_reg[0:NREG-1];
    reg [31:0] active_reg[0:NREG-1];
    reg        map_bad_reg;
    reg        refused_reg;

    wire       map_do = map_apply_req || init_req;
    wire       map_allowed = init_req || !init_done || map_idle;
    wire       map_ok = map_do && !map_bad_reg && map_allowed;
    wire       map_fail = map_do && !map_ok;

    genvar gr;
    generate
        for (gr = 0; gr < NREG; gr = gr + 1) begin : g_reg
            localparam [1:0] SEL = gr;
            always @(posedge clk) begin
                if (rst) begin
                    shadow_reg[gr] <= reg_reset(gr);
                end else if (map_wr && map_sel == SEL) begin
                    shadow_reg[gr] <= (shadow_reg[gr] & ~reg_wmask) | (reg_wdata & reg_wmask);
                end
            end

            always @(posedge clk) begin
                if (rst) begin
                    active_reg[gr] <= reg_reset(gr);
                end else if (map_ok) begin
                    active_reg[gr] <= shadow_reg[gr];
                end
            end

        end
    endgenerate

    // ------------------------------------------------------------------ shadow set check
    function [63:0] field_mask;
        input [4:0] pos;
        input [5:0] width;
        begin
            field_mask = ((64'd1 << width) - 64'd1) << pos;
        end
    endfunction

    /* verilator lint_off UNUSEDSIGNAL */
    // Reserved bits of the shadow registers are stored but take no part in the check.
    wire [31:0] sh_map0 = shadow_reg[R_MAP0];
    wire [31:0] sh_map1 = shadow_reg[R_MAP1];
    wire [31:0] sh_limit = shadow_reg[R_LIMIT];
    wire [31:0] sh_map2 = shadow_reg[R_MAP2];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [ 4:0] sh_row_w = sh_map2[4:0];
    wire [ 3:0] sh_col_w = sh_map2[11:8];
    wire [ 5:0] sh_colf_w = {2'b00, sh_col_w} - 6'd3;
    wire        width_bad = (sh_row_w == 5'd0) || (sh_row_w > ROW_MAX) ||
        (sh_col_w < COL_MIN) || (sh_col_w > COL_MAX);
    // Mapped width with the programmed row and column widths (at most MAP_W).
    wire [ 5:0] map_sum = FIXED_W6 + {1'b0, sh_row_w} + sh_colf_w;

    wire [63:0] m_rank = (RANK_BITS > 0) ? field_mask(sh_map0[4:0], RANK_W6) : 64'd0;
    wire [63:0] m_bg = field_mask(sh_map0[12:8], BG_W6);
    wire [63:0] m_ba = field_mask(sh_map0[20:16], BA_W6);
    wire [63:0] m_row = field_mask(sh_map0[28:24], {1'b0, sh_row_w});
    wire [63:0] m_col = field_mask(sh_map1[4:0], sh_colf_w);
    wire [63:0] m_all = m_rank | m_bg | m_ba | m_row | m_col;
    wire        overlap = |(m_rank & (m_bg | m_ba | m_row | m_col)) ||
        |(m_bg & (m_ba | m_row | m_col)) || |(m_ba & (m_row | m_col)) || |(m_row & m_col);
    wire        outside = |(m_all >> map_sum);
    wire        xor_bad = sh_map1[8] && (({1'b0, sh_map1[20:16]} + BG_W6) > {1'b0, sh_row_w});
    wire [63:0] map_size = 64'd1 << map_sum;  // lines
    wire        limit_bad = ({32'd0, sh_limit} > map_size) || ((sh_limit & GRAN_MASK) != 32'd0);

    always @(posedge clk) begin
        if (rst) begin
            map_bad_reg <= 1'b0;
        end else begin
            map_bad_reg <= width_bad || overlap || outside || xor_bad || limit_bad;
        end
    end

    always @(posedge clk) begin
        if (rst || map_ok) begin
            refused_reg <= 1'b0;
        end else if (map_fail) begin
            refused_reg <= 1'b1;
        end
    end

    // ------------------------------------------------------------------ read data
    always @* begin
        if (in_map_sh) begin
            rdata = shadow_reg[map_sel];
        end else if (map_legacy) begin
            rdata = active_reg[map_sel];
        end else begin
            rdata = 32'd0;
        end
    end

    // ------------------------------------------------------------------ outputs
    /* verilator lint_off UNUSEDSIGNAL */
    // MAP_LIMIT is 32 bits; the limit output is LADDR_W bits (wider or narrower). Reserved
    // bits of the active registers are not used.
    wire [63:0] limit64 = {32'd0, active_reg[R_LIMIT]};
    wire [31:0] act_map0 = active_reg[R_MAP0];
    wire [31:0] act_map1 = active_reg[R_MAP1];
    wire [31:0] act_map2 = active_reg[R_MAP2];
    /* verilator lint_on UNUSEDSIGNAL */

    assign map_err            = map_bad_reg || refused_reg;
    assign map_refused        = map_fail;
    assign cfg_map_limit      = limit64[LADDR_W-1:0];
    assign cfg_map_rank_pos   = act_map0[4:0];
    assign cfg_map_bg_pos     = act_map0[12:8];
    assign cfg_map_ba_pos     = act_map0[20:16];
    assign cfg_map_row_pos    = act_map0[28:24];
    assign cfg_map_col_pos    = act_map1[4:0];
    assign cfg_map_bg_xor_en  = act_map1[8];
    assign cfg_map_bg_xor_pos = act_map1[20:16];
    assign cfg_map_row_w      = act_map2[4:0];
    assign cfg_map_col_w      = act_map2[11:8];

endmodule
