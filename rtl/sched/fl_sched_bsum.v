// fl_sched_bsum: per-bank summaries of both transaction queues, one register stage.
//
// For every bank, from the entries of the read and the write queue in cycle t, registered
// for use in t+1 (one cycle old there; they steer policy only, never timing or bank state):
// - hit_cnt: valid entries that hit the open row (0, 1, 2, 3 = three or more), excluding the
//   entry whose column command is on the bus; used for the auto-precharge decision;
// - pre_allow: a PRE of the bank is allowed: no eligible entry hits the open row, or a
//   priority entry (aged or urgent, eligible) misses it while no priority entry hits it (the
//   age limit and urgent reads override row hits);
// - col_hold: the latter case: column commands of other entries to the bank wait, so the PRE
//   can go.
// Latency: one cycle. Handshakes: none.
module fl_sched_bsum #(
    parameter integer NR     = 32,
    parameter integer NW     = 32,
    parameter integer BANK_W = 5,
    parameter integer NBANK  = 32
) (
    input  wire                   clk,
    input  wire                   rst,
    // ---------------------------------------------------------------- read queue entries
    input  wire [  NR*BANK_W-1:0] rq_bank,
    input  wire [         NR-1:0] rq_vhit,
    input  wire [         NR-1:0] rq_ehit,
    input  wire [         NR-1:0] rq_prio_miss,
    input  wire [         NR-1:0] rq_prio_hit,
    // ---------------------------------------------------------------- write queue entries
    input  wire [  NW*BANK_W-1:0] wq_bank,
    input  wire [         NW-1:0] wq_vhit,
    input  wire [         NW-1:0] wq_ehit,
    input  wire [         NW-1:0] wq_prio_miss,
    input  wire [         NW-1:0] wq_prio_hit,
    // ---------------------------------------------------------------- summaries, per bank
    output reg  [    NBANK*2-1:0] bs_hit_cnt,
    output reg  [      NBANK-1:0] bs_pre_allow,
    output reg  [      NBANK-1:0] bs_col_hold
);

    localparam integer M = NR + NW;

    initial begin
        if (NBANK != (1 << BANK_W)) begin
            $error("fl_sched_bsum: NBANK must be 2**BANK_W (%m)");
            $finish;
        end
    end

    wire [M*BANK_W-1:0] ent_bank = {wq_bank, rq_bank};
    wire [       M-1:0] ent_vhit = {wq_vhit, rq_vhit};
    wire [       M-1:0] ent_ehit = {wq_ehit, rq_ehit};
    wire [       M-1:0] ent_prio_miss = {wq_prio_miss, rq_prio_miss};
    wire [       M-1:0] ent_prio_hit = {wq_prio_hit, rq_prio_hit};

    wire [ NBANK*2-1:0] cnt_next;
    wire [   NBANK-1:0] pre_allow_next;
    wire [   NBANK-1:0] col_hold_next;

    genvar b;
    genvar e;
    generate
        for (b = 0; b < NBANK; b = b + 1) begin : g_bank
            localparam [BANK_W-1:0] BANK = b;
            wire [M-1:0] sel;
            wire         ge1;
            wire         ge2;
            wire         ge3;
            wire         ehit;
            wire         prio_miss;
            wire         prio_hit;
            for (e = 0; e < M; e = e + 1) begin : g_sel
                assign sel[e] = ent_bank[e*BANK_W+:BANK_W] == BANK;
            end
            fl_sched_cnt3 #(
                .N(M)
            ) u_cnt (
                .in (sel & ent_vhit),
                .ge1(ge1),
                .ge2(ge2),
                .ge3(ge3)
            );
            assign cnt_next[b*2+:2] = ge3 ? 2'd3 : (ge2 ? 2'd2 : (ge1 ? 2'd1 : 2'd0));
            assign ehit = |(sel & ent_ehit);
            assign prio_miss = |(sel & ent_prio_miss);
            assign prio_hit = |(sel & ent_prio_hit);
            assign pre_allow_next[b] = !ehit || (prio_miss && !prio_hit);
            assign col_hold_next[b] = prio_miss && !prio_hit;
        end
    endgenerate

    always @(posedge clk) begin
        if (rst) begin
            bs_hit_cnt   <= {(NBANK * 2) {1'b0}};
            bs_pre_allow <= {NBANK{1'b0}};
            bs_col_hold  <= {NBANK{1'b0}};
        end else begin
            bs_hit_cnt   <= cnt_next;
            bs_pre_allow <= pre_allow_next;
            bs_col_hold  <= col_hold_next;
        end
    end

endmodule
