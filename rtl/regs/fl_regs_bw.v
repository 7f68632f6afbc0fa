// fl_regs_bw: registers of the bandwidth regulators (doc/registers.rst, "Bandwidth
// regulators"), a block of the APB register file. Per port p at 0x400 + 0x20 * p: BW_RD and
// BW_WR (RW), BW_RD_BYTES, BW_WR_BYTES, BW_RD_HELD, BW_WR_HELD (RO, 32-bit counters that wrap
// and clear on PERF_CTRL.clear); URGENT_BUDGET at 0x4C0 (RW). The registers of ports 0 to 5 are
// decoded in every configuration; those of ports the configuration does not build read 0 and
// ignore writes. Reserved bits read 0.
// Latency: a write accepted in cycle t (reg_wr) changes the configuration outputs in t+1; the
// read data of the decoded address is combinational (fl_regs registers its answer). Events
// (registered by fl_arb_bw) are counted in the cycle they arrive.
// Handshakes: none; fl_regs decodes the access, refuses writes to the RO registers and passes
// reg_wr only for an accepted write.
module fl_regs_bw #(
    parameter integer NUM_PORTS  = 6,
    parameter integer LINE_BYTES = 64
) (
    input  wire                    clk,                // registers: runs with every access
    input  wire [   NUM_PORTS-1:0] cnt_clk,            // port p's counters: accesses, events
    input  wire                    rst,
    // ---------------------------------------------------------------- register access
    input  wire [            11:0] reg_addr,
    input  wire                    reg_wr,             // accepted write at reg_addr
    input  wire [            31:0] reg_wdata,
    input  wire [            31:0] reg_wmask,          // byte strobes as a bit mask
    input  wire                    perf_clear,         // PERF_CTRL.clear pulse
    output reg                     dec_rw,             // reg_addr is an RW register here
    output reg                     dec_ro,             // reg_addr is an RO register here
    output reg  [            31:0] rdata,
    // ---------------------------------------------------------------- configuration
    output wire [NUM_PORTS*32-1:0] cfg_bw_rd,
    output wire [NUM_PORTS*32-1:0] cfg_bw_wr,
    output wire [             7:0] cfg_urgent_grants,
    output wire [            15:0] cfg_urgent_window,
    // ---------------------------------------------------------------- events, per port
    input  wire [   NUM_PORTS-1:0] ev_rd_grant,
    input  wire [   NUM_PORTS-1:0] ev_wr_grant,
    input  wire [   NUM_PORTS-1:0] ev_rd_held,
    input  wire [   NUM_PORTS-1:0] ev_wr_held
);

    localparam [11:0] A_BW_BASE = 12'h400;
    localparam [11:0] A_URGENT_BUDGET = 12'h4C0;
    localparam integer MAP_PORTS = 6;  // ports with registers in the map
    localparam [2:0] MAP_PORTS_SEL = 3'd6;
    // Word offsets inside a port's 0x20 window.
    localparam [2:0] W_RD = 3'd0;
    localparam [2:0] W_WR = 3'd1;
    localparam [2:0] W_RD_BYTES = 3'd2;
    localparam [2:0] W_WR_BYTES = 3'd3;
    localparam [2:0] W_RD_HELD = 3'd4;
    localparam [2:0] W_WR_HELD = 3'd5;
    // BW_RD / BW_WR: rate[15:0], burst[27:16], contend[30], en[31].
    localparam [31:0] BW_MASK = 32'hCFFF_FFFF;
    localparam [31:0] URGENT_BUDGET_MASK = 32'h00FF_FFFF;
    localparam [31:0] URGENT_BUDGET_RESET = 32'h0004_0000;
    localparam integer LINE_BYTES_I = LINE_BYTES;
    localparam [31:0] BYTES_STEP = LINE_BYTES_I[31:0];
    localparam [31:0] HELD_STEP = 32'd1;

    initial begin
        if (NUM_PORTS < 1 || NUM_PORTS > MAP_PORTS) begin
            $error("fl_regs_bw: the register map has regulators for 1..6 ports (%m)");
            $finish;
        end
    end

    // ------------------------------------------------------------------ decode
    wire       in_ports = reg_addr >= A_BW_BASE && reg_addr < A_URGENT_BUDGET;
    wire [2:0] port_sel = reg_addr[7:5];
    wire [2:0] word_sel = reg_addr[4:2];

    always @* begin
        dec_rw = 1'b0;
        dec_ro = 1'b0;
        if (reg_addr == A_URGENT_BUDGET) begin
            dec_rw = 1'b1;
        end else if (in_ports) begin
            dec_rw = word_sel == W_RD || word_sel == W_WR;
            dec_ro = word_sel == W_RD_BYTES || word_sel == W_WR_BYTES ||
                word_sel == W_RD_HELD || word_sel == W_WR_HELD;
        end
    end

    // ------------------------------------------------------------------ storage
    reg  [31:0] urgent_budget_reg;
    wire [31:0] port_word[0:MAP_PORTS-1];

    always @(posedge clk) begin
        if (rst) begin
            urgent_budget_reg <= URGENT_BUDGET_RESET;
        end else if (reg_wr && reg_addr == A_URGENT_BUDGET) begin
            urgent_budget_reg <= ((urgent_budget_reg & ~reg_wmask) | (reg_wdata & reg_wmask))
                                 & URGENT_BUDGET_MASK;
        end
    end

    genvar gp;
    generate
        for (gp = 0; gp < MAP_PORTS; gp = gp + 1) begin : g_port
            if (gp < NUM_PORTS) begin : g_built
                reg  [31:0] bw_rd_reg;
                reg  [31:0] bw_wr_reg;
                reg  [31:0] rd_bytes_reg;
                reg  [31:0] wr_bytes_reg;
                reg  [31:0] rd_held_reg;
                reg  [31:0] wr_held_reg;
                wire        sel = in_ports && port_sel == gp;
                reg  [31:0] word;

                always @(posedge clk) begin
                    if (rst) begin
                        bw_rd_reg <= 32'd0;
                        bw_wr_reg <= 32'd0;
                    end else if (reg_wr && sel && word_sel == W_RD) begin
                        bw_rd_reg <= ((bw_rd_reg & ~reg_wmask) | (reg_wdata & reg_wmask)) & BW_MASK;
                    end else if (reg_wr && sel && word_sel == W_WR) begin
                        bw_wr_reg <= ((bw_wr_reg & ~reg_wmask) | (reg_wdata & reg_wmask)) & BW_MASK;
                    end
                end

                // Counters wrap; a clear wins over an event of the same cycle.
                always @(posedge cnt_clk[gp]) begin
                    if (rst || perf_clear) begin
                        rd_bytes_reg <= 32'd0;
                        wr_bytes_reg <= 32'd0;
                        rd_held_reg  <= 32'd0;
                        wr_held_reg  <= 32'd0;
                    end else begin
                        if (ev_rd_grant[gp]) begin
                            rd_bytes_reg <= rd_bytes_reg + BYTES_STEP;
                        end
                        if (ev_wr_grant[gp]) begin
                            wr_bytes_reg <= wr_bytes_reg + BYTES_STEP;
                        end
                        if (ev_rd_held[gp]) begin
                            rd_held_reg <= rd_held_reg + HELD_STEP;
                        end
                        if (ev_wr_held[gp]) begin
                            wr_held_reg <= wr_held_reg + HELD_STEP;
                        end
                    end
                end

                always @* begin
                    case (word_sel)
                        W_RD:       word = bw_rd_reg;
                        W_WR:       word = bw_wr_reg;
                        W_RD_BYTES: word = rd_bytes_reg;
                        W_WR_BYTES: word = wr_bytes_reg;
                        W_RD_HELD:  word = rd_held_reg;
                        W_WR_HELD:  word = wr_held_reg;
                        default:    word = 32'd0;
                    endcase
                end

                assign port_word[gp] = word;
                assign cfg_bw_rd[gp*32+:32] = bw_rd_reg;
                assign cfg_bw_wr[gp*32+:32] = bw_wr_reg;
            end else begin : g_absent
                assign port_word[gp] = 32'd0;
            end
        end
    endgenerate

    // ------------------------------------------------------------------ read data
    always @* begin
        if (reg_addr == A_URGENT_BUDGET) begin
            rdata = urgent_budget_reg;
        end else if (in_ports && port_sel < MAP_PORTS_SEL) begin
            rdata = port_word[port_sel];
        end else begin
            rdata = 32'd0;
        end
    end

    assign cfg_urgent_grants = urgent_budget_reg[7:0];
    assign cfg_urgent_window = urgent_budget_reg[23:8];

endmodule
