// fl_regs_irq: interrupt registers of the register file (doc/registers.rst): IRQ_RAW (set by
// one-cycle events, write 1 to clear, a new event wins over a same-cycle clear of its bit),
// IRQ_EN, IRQ_STATUS (IRQ_RAW & IRQ_EN), the edge detectors of the level inputs and the sticky
// STATUS bits train_done and ctrlupd_err. irq is the OR of IRQ_RAW & IRQ_EN, registered.
// The events come from running units at any cycle: this block runs on the free core clock.
// Latency: an event sets its IRQ_RAW bit in the next cycle and irq one cycle later; a write
// accepted in cycle t (reg_wr) is visible in t+1. The clear outputs (ce_clear, ue_clear,
// poison_clear) are decodes of the access in t. Read data is combinational.
// Handshakes: none.
module fl_regs_irq #(
    parameter integer NUM_RANKS = 2
) (
    input  wire                 clk,
    input  wire                 rst,
    // ---------------------------------------------------------------- register access
    input  wire [         11:0] reg_addr,
    input  wire                 reg_wr,             // accepted write at reg_addr
    /* verilator lint_off UNUSEDSIGNAL */
    // IRQ_RAW and IRQ_EN have 15 bits: the upper bits of the word are not used.
    input  wire [         31:0] reg_wdata,
    input  wire [         31:0] reg_wmask,          // byte strobes as a bit mask
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                  dec_rw,             // reg_addr is an RW register here
    output reg                  dec_ro,             // reg_addr is an RO register here
    output reg  [         31:0] rdata,
    output wire                 ce_clear,           // IRQ_RAW.ecc_ce written with 1
    output wire                 ue_clear,           // IRQ_RAW.ecc_ue written with 1
    output wire                 poison_clear,       // IRQ_RAW.poison written with 1
    // ---------------------------------------------------------------- events and levels
    input  wire                 ecc_ev_cerr,
    input  wire                 ecc_ev_uerr,
    input  wire                 wb_poison_ev,
    input  wire                 init_done,          // level
    input  wire                 train_done,         // pulse
    input  wire [NUM_RANKS-1:0] train_pass,
    input  wire                 map_refused,        // pulse
    input  wire                 timing_applied,     // pulse: timing set applied in SR
    input  wire                 timing_err,         // pulse: apply refused
    input  wire                 apb_err,            // pulse: refused access, bad REF write
    input  wire                 init_seq_err,       // level
    input  wire                 init_phy_lost,      // level
    input  wire                 ctrlupd_err,        // pulse
    input  wire                 ev_freq_done,
    input  wire                 ev_freq_refused,
    input  wire                 ev_freq_timeout,
    // ---------------------------------------------------------------- status and interrupt
    output wire                 train_done_st,      // STATUS.train_done
    output wire                 ctrlupd_err_st,     // STATUS.ctrlupd_err
    output reg                  irq
);

    localparam [11:0] A_IRQ_RAW = 12'h240;
    localparam [11:0] A_IRQ_EN = 12'h244;
    localparam [11:0] A_IRQ_STATUS = 12'h248;

    // IRQ bits.
    localparam integer I_CE = 0;
    localparam integer I_UE = 1;
    localparam integer I_POISON = 2;
    localparam integer I_INIT = 3;
    localparam integer I_TRAIN = 4;
    localparam integer I_MAP = 5;
    localparam integer I_APPLIED = 6;
    localparam integer I_TERR = 7;
    localparam integer I_APB = 8;
    localparam integer I_INIT_ERR = 9;
    localparam integer I_PHY_LOST = 10;
    localparam integer I_CTRLUPD = 11;
    localparam integer I_FREQ_DONE = 12;
    localparam integer I_FREQ_REFUSED = 13;
    localparam integer I_FREQ_TIMEOUT = 14;
    localparam integer IRQ_W = 15;

    reg  [IRQ_W-1:0] irq_raw_reg;
    reg  [IRQ_W-1:0] irq_en_reg;
    reg              ctrlupd_err_st_reg;  // STATUS.ctrlupd_err: sticky until IRQ_RAW W1C
    reg              phy_lost_q_reg;
    reg              seq_err_q_reg;
    reg              init_done_q_reg;
    reg              train_done_st_reg;   // STATUS.train_done: set by the one-cycle train_done
    reg              train_done_q_reg;

    // ------------------------------------------------------------------ decode
    always @* begin
        dec_rw = (reg_addr == A_IRQ_RAW) || (reg_addr == A_IRQ_EN);
        dec_ro = (reg_addr == A_IRQ_STATUS);
    end

    wire             irq_w1c = reg_wr && reg_addr == A_IRQ_RAW;
    wire [IRQ_W-1:0] irq_clr = irq_w1c ? (reg_wdata[IRQ_W-1:0] & reg_wmask[IRQ_W-1:0])
                                       : {IRQ_W{1'b0}};
    assign ce_clear     = irq_clr[I_CE];
    assign ue_clear     = irq_clr[I_UE];
    assign poison_clear = irq_clr[I_POISON];

    always @(posedge clk) begin
        if (rst) begin
            irq_en_reg <= {IRQ_W{1'b0}};
        end else if (reg_wr && reg_addr == A_IRQ_EN) begin
            irq_en_reg <= (irq_en_reg & ~reg_wmask[IRQ_W-1:0])
                          | (reg_wdata[IRQ_W-1:0] & reg_wmask[IRQ_W-1:0]);
        end
    end

    // ------------------------------------------------------------------ edges and sticky bits
    always @(posedge clk) begin
        if (rst) begin
            init_done_q_reg    <= 1'b0;
            train_done_st_reg  <= 1'b0;
            train_done_q_reg   <= 1'b0;
            phy_lost_q_reg     <= 1'b0;
            seq_err_q_reg      <= 1'b0;
            ctrlupd_err_st_reg <= 1'b0;
        end else begin
            init_done_q_reg    <= init_done;
            train_done_st_reg  <= train_done_st_reg || train_done;
            train_done_q_reg   <= train_done;
            phy_lost_q_reg     <= init_phy_lost;
            seq_err_q_reg      <= init_seq_err;
            ctrlupd_err_st_reg <= ctrlupd_err || (ctrlupd_err_st_reg && !irq_clr[I_CTRLUPD]);
        end
    end

    // ------------------------------------------------------------------ raw bits and output
    wire [IRQ_W-1:0] irq_set;
    wire             train_all_pass = (train_pass == {NUM_RANKS{1'b1}});
    assign irq_set[I_CE]           = ecc_ev_cerr;
    assign irq_set[I_UE]           = ecc_ev_uerr;
    assign irq_set[I_POISON]       = wb_poison_ev;
    assign irq_set[I_INIT]         = init_done && !init_done_q_reg;
    assign irq_set[I_TRAIN]        = train_done && !train_done_q_reg && !train_all_pass;
    assign irq_set[I_MAP]          = map_refused;
    assign irq_set[I_APPLIED]      = timing_applied;
    assign irq_set[I_TERR]         = timing_err;
    assign irq_set[I_APB]          = apb_err;
    assign irq_set[I_INIT_ERR]     = init_seq_err && !seq_err_q_reg;
    assign irq_set[I_PHY_LOST]     = init_phy_lost && !phy_lost_q_reg;
    assign irq_set[I_CTRLUPD]      = ctrlupd_err;
    assign irq_set[I_FREQ_DONE]    = ev_freq_done;
    assign irq_set[I_FREQ_REFUSED] = ev_freq_refused;
    assign irq_set[I_FREQ_TIMEOUT] = ev_freq_timeout;

    // A new event wins over a same-cycle clear of its bit.
    always @(posedge clk) begin
        if (rst) begin
            irq_raw_reg <= {IRQ_W{1'b0}};
            irq         <= 1'b0;
        end else begin
            irq_raw_reg <= (irq_raw_reg & ~irq_clr) | irq_set;
            irq         <= |(irq_raw_reg & irq_en_reg);
        end
    end

    always @* begin
        case (reg_addr)
            A_IRQ_RAW:    rdata = {{(32 - IRQ_W) {1'b0}}, irq_raw_reg};
            A_IRQ_EN:     rdata = {{(32 - IRQ_W) {1'b0}}, irq_en_reg};
            A_IRQ_STATUS: rdata = {{(32 - IRQ_W) {1'b0}}, irq_raw_reg & irq_en_reg};
            default:      rdata = 32'd0;
        endcase
    end

    assign train_done_st  = train_done_st_reg;
    assign ctrlupd_err_st = ctrlupd_err_st_reg;

endmodule
