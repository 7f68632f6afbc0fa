`include "fl_defs.vh"

// fl_sched_rcmd: may a rank command (PREA, REF, MRS, ZQCS, ZQCL, SRE, SRX, PDE, PDX) issue,
// combinational, from fl_bank's flags (which apply to an issue in the cycle after next).
// ok: the flags allow it (PREA: every bank of the rank allows a PRE; the others: the rank flag,
// which fl_bank sets only with every bank of the rank closed where the state rules ask).
// phase: earliest phase (PREA: the latest earliest-PRE phase of the rank's banks; the others
// are legal from phase 0). nop: a type that is not a rank command (NOP, ACT, PRE, reserved
// codes): it is acknowledged without a command. any_open: some bank of the rank is open.
module fl_sched_rcmd #(
    parameter integer BANK_W    = 5,
    parameter integer NBANK     = 32,
    parameter integer NUM_RANKS = 2
) (
    input  wire [ `FL_ROW_TYPE_W-1:0] cmd_type,
    input  wire                       cmd_rank,
    input  wire [          NBANK-1:0] bank_open,
    input  wire [          NBANK-1:0] bank_pre_ok,
    input  wire [        NBANK*2-1:0] bank_pre_ph,
    input  wire [      NUM_RANKS-1:0] rank_ref_ok,
    input  wire [      NUM_RANKS-1:0] rank_mrs_ok,
    input  wire [      NUM_RANKS-1:0] rank_zq_ok,
    input  wire [      NUM_RANKS-1:0] rank_sr_ok,
    input  wire [      NUM_RANKS-1:0] rank_pd_ok,
    output reg                        ok,
    output reg                        nop,
    output reg  [    `FL_PHASE_W-1:0] phase,
    output wire                       any_open
);

    localparam integer BPR = NBANK / 2;
    localparam integer PH_W = `FL_PHASE_W;

    initial begin
        if ((NBANK != (1 << BANK_W)) || (NUM_RANKS < 1) || (NUM_RANKS > 2)) begin
            $error("fl_sched_rcmd: NBANK must be 2**BANK_W, NUM_RANKS 1 or 2 (%m)");
            $finish;
        end
    end

    // Flags of an absent rank read as "not allowed".
    wire [1:0] ref_ok2 = {(NUM_RANKS > 1) && rank_ref_ok[NUM_RANKS-1], rank_ref_ok[0]};
    wire [1:0] mrs_ok2 = {(NUM_RANKS > 1) && rank_mrs_ok[NUM_RANKS-1], rank_mrs_ok[0]};
    wire [1:0] zq_ok2 = {(NUM_RANKS > 1) && rank_zq_ok[NUM_RANKS-1], rank_zq_ok[0]};
    wire [1:0] sr_ok2 = {(NUM_RANKS > 1) && rank_sr_ok[NUM_RANKS-1], rank_sr_ok[0]};
    wire [1:0] pd_ok2 = {(NUM_RANKS > 1) && rank_pd_ok[NUM_RANKS-1], rank_pd_ok[0]};

    wire [BPR-1:0] open_r = cmd_rank ? bank_open[BPR+:BPR] : bank_open[0+:BPR];
    wire [BPR-1:0] pre_ok_r = cmd_rank ? bank_pre_ok[BPR+:BPR] : bank_pre_ok[0+:BPR];
    wire [BPR*PH_W-1:0] pre_ph_r = cmd_rank ? bank_pre_ph[BPR*PH_W+:BPR*PH_W] :
        bank_pre_ph[0+:BPR*PH_W];

    assign any_open = |open_r;

    // Latest earliest-PRE phase over the rank's banks (bitwise maximum of 2-bit values).
    wire [BPR-1:0] ph_hi;
    wire [BPR-1:0] ph_lo;
    genvar b;
    generate
        for (b = 0; b < BPR; b = b + 1) begin : g_ph
            assign ph_hi[b] = pre_ph_r[b*PH_W+1];
            assign ph_lo[b] = pre_ph_r[b*PH_W];
        end
    endgenerate
    wire       prea_hi = |ph_hi;
    wire       prea_lo = prea_hi ? |(ph_hi & ph_lo) : |ph_lo;
    wire [1:0] prea_ph = {prea_hi, prea_lo};

    always @* begin
        ok    = 1'b0;
        nop   = 1'b0;
        phase = {PH_W{1'b0}};
        case (cmd_type)
            `FL_ROW_PREA: begin
                ok    = &pre_ok_r;
                phase = prea_ph;
            end
            `FL_ROW_REF:  ok = ref_ok2[cmd_rank];
            `FL_ROW_MRS:  ok = mrs_ok2[cmd_rank];
            `FL_ROW_ZQCS: ok = zq_ok2[cmd_rank];
            `FL_ROW_ZQCL: ok = zq_ok2[cmd_rank];
            `FL_ROW_SRE:  ok = sr_ok2[cmd_rank];
            `FL_ROW_SRX:  ok = sr_ok2[cmd_rank];
            `FL_ROW_PDE:  ok = pd_ok2[cmd_rank];
            `FL_ROW_PDX:  ok = pd_ok2[cmd_rank];
            default: begin
                ok  = 1'b1;
                nop = 1'b1;
            end
        endcase
    end

endmodule
