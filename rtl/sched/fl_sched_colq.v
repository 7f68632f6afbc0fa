`include "fl_defs.vh"

// fl_sched_colq: second scheduler stage, column side, for one transaction queue,
// combinational.
// Per entry: the registered candidate of the first stage is checked against the command on
// the bus now (the back-to-back rule of the architecture document: column after column in the
// same direction, same rank and other group or other rank, at the rule's phase; nothing to the
// bank of a row command or the rank of a rank command; not the entry on the bus), against
// rank_block, against the queue's entry state now (still offered, not blocked, and for a WR
// no fill needed: a partial read hit can set q_fill after the first stage sampled it, and the
// WR must then wait for the fill RD), and classified by class (urgent, aged, other) and
// command type (direction, rank and bank group relative to the last column command). avail
// reports, per class and type, whether some entry qualifies; the caller chooses the class and
// types (best_cls, best_type) and this block picks the oldest such entry and returns its
// fields.
// In-order mode: h1 only, or h2 while h1's column command is on the bus.
module fl_sched_colq #(
    parameter integer N      = 32,
    parameter integer BANK_W = 5,
    parameter integer BG_W   = 2,
    parameter integer BA_W   = 2,
    parameter integer COL_W  = 10,
    parameter integer TW     = 6
) (
    // ---------------------------------------------------------------- first-stage registers
    input  wire [            N-1:0] c_rdy,
    input  wire [            N-1:0] c_urg,
    input  wire [            N-1:0] c_aged,
    input  wire [            N-1:0] c_rd,
    input  wire [            N-1:0] c_ap,
    input  wire [N*`FL_PHASE_W-1:0] c_ph,
    input  wire [            N-1:0] c_h1,
    input  wire [            N-1:0] c_h2,
    input  wire [            N-1:0] c_miss,
    // ---------------------------------------------------------------- queue entries
    input  wire [            N-1:0] q_valid,
    input  wire [            N-1:0] q_block,   // write queue only
    input  wire [            N-1:0] q_fill,    // write queue only
    input  wire [     N*BANK_W-1:0] q_bank,
    input  wire [      N*COL_W-1:0] q_col,
    input  wire [         N*TW-1:0] q_tag,
    input  wire [          N*N-1:0] q_older,
    // ---------------------------------------------------------------- command bus now
    input  wire                     bus_col_valid,
    input  wire                     bus_col_write,
    input  wire [       BANK_W-1:0] bus_col_bank,
    input  wire                     bus_col_here,
    input  wire [    $clog2(N)-1:0] bus_col_idx,
    input  wire                     bus_row_valid,
    input  wire                     bus_row_rank_cmd,
    input  wire [       BANK_W-1:0] bus_row_bank,
    // One cycle after the bus command: allowed and earliest phase, 0 same rank other group,
    // 1 other rank.
    input  wire [              1:0] ob_ok,
    input  wire [2*`FL_PHASE_W-1:0] ob_ph,
    // ---------------------------------------------------------------- history, control
    input  wire                     last_rank,
    input  wire [         BG_W-1:0] last_bg,
    input  wire [              1:0] rank_block,
    input  wire                     go,
    input  wire                     mode_inorder,
    // ---------------------------------------------------------------- choice
    output wire [             23:0] avail,     // [class * 8 + type], class 0 urgent, 1 aged
    input  wire [              2:0] best_cls,  // one-hot
    input  wire [              7:0] best_type, // allowed types
    output wire                     sel_valid,
    output wire [    $clog2(N)-1:0] sel_idx,
    output reg  [       BANK_W-1:0] sel_bank,
    output reg  [        COL_W-1:0] sel_col,
    output reg  [           TW-1:0] sel_tag,
    output reg  [  `FL_PHASE_W-1:0] sel_phase,
    output reg                      sel_ap,
    output reg                      sel_rd,
    output reg                      sel_miss
);

    localparam integer IDX_W = $clog2(N);
    localparam integer PH_W = `FL_PHASE_W;

    wire [N-1:0] r2;
    wire [N-1:0] cls_u;
    wire [N-1:0] cls_a;
    wire [N-1:0] cls_n;
    wire [N*3-1:0] typ;
    wire [N*PH_W-1:0] ph2;
    wire [N-1:0] pick_req;
    wire [N-1:0] pick;
    wire h1_on_bus;

    genvar i;
    generate
        for (i = 0; i < N; i = i + 1) begin : g_entry
            localparam [IDX_W-1:0] ENTRY = i;
            wire [BANK_W-1:0] bank = q_bank[i*BANK_W+:BANK_W];
            wire rank = bank[BANK_W-1];
            wire [BG_W-1:0] bg = bank[BA_W+:BG_W];
            wire same_rank = rank == bus_col_bank[BANK_W-1];
            wire same_bg = bg == bus_col_bank[BA_W+:BG_W];
            wire excl = bus_col_here && (bus_col_idx == ENTRY);
            wire ob_col = !bus_col_valid ||
                ((c_rd[i] == !bus_col_write) && (same_rank ? (!same_bg && ob_ok[0]) : ob_ok[1]));
            wire ob_row = !bus_row_valid ||
                (bus_row_rank_cmd ? (rank != bus_row_bank[BANK_W-1]) : (bank != bus_row_bank));
            wire [PH_W-1:0] ph_b2b = !bus_col_valid ? {PH_W{1'b0}} :
                (same_rank ? ob_ph[0+:PH_W] : ob_ph[PH_W+:PH_W]);
            wire [PH_W-1:0] ph1 = c_ph[i*PH_W+:PH_W];
            wire order_ok = !mode_inorder || c_h1[i] || (c_h2[i] && h1_on_bus);

            assign r2[i] = c_rdy[i] && go && ob_col && ob_row && !excl && !rank_block[rank] &&
                order_ok && q_valid[i] && !q_block[i] && (c_rd[i] || !q_fill[i]);
            assign ph2[i*PH_W+:PH_W] = (ph1 > ph_b2b) ? ph1 : ph_b2b;
            assign cls_u[i] = c_urg[i];
            assign cls_a[i] = c_aged[i] && !c_urg[i];
            assign cls_n[i] = !c_aged[i] && !c_urg[i];
            assign typ[i*3+:3] = {!c_rd[i], rank != last_rank, bg != last_bg};
            assign pick_req[i] = r2[i] &&
                ((cls_u[i] && best_cls[0]) || (cls_a[i] && best_cls[1]) ||
                 (cls_n[i] && best_cls[2])) && best_type[typ[i*3+:3]];
        end
    endgenerate

    // The in-order head's column command is on the bus: its successor may follow.
    wire [N-1:0] bus_sel;
    generate
        for (i = 0; i < N; i = i + 1) begin : g_bus_sel
            localparam [IDX_W-1:0] ENTRY = i;
            assign bus_sel[i] = bus_col_here && (bus_col_idx == ENTRY);
        end
    endgenerate
    assign h1_on_bus = |(c_h1 & bus_sel);

    // Availability per class and type.
    genvar c;
    genvar t;
    generate
        for (c = 0; c < 3; c = c + 1) begin : g_cls
            wire [N-1:0] in_cls = (c == 0) ? cls_u : ((c == 1) ? cls_a : cls_n);
            for (t = 0; t < 8; t = t + 1) begin : g_type
                wire [N-1:0] match;
                for (i = 0; i < N; i = i + 1) begin : g_match
                    assign match[i] = r2[i] && in_cls[i] && (typ[i*3+:3] == t);
                end
                assign avail[c*8+t] = |match;
            end
        end
    endgenerate

    fl_sched_oldest #(
        .N(N)
    ) u_oldest (
        .req   (pick_req),
        .older (q_older),
        .oldest(pick)
    );

    fl_onehot_enc #(
        .N(N)
    ) u_enc (
        .onehot(pick),
        .idx   (sel_idx),
        .valid (sel_valid)
    );

    integer e;
    always @* begin
        sel_bank  = {BANK_W{1'b0}};
        sel_col   = {COL_W{1'b0}};
        sel_tag   = {TW{1'b0}};
        sel_phase = {PH_W{1'b0}};
        sel_ap    = 1'b0;
        sel_rd    = 1'b0;
        sel_miss  = 1'b0;
        for (e = 0; e < N; e = e + 1) begin
            sel_bank  = sel_bank | ({BANK_W{pick[e]}} & q_bank[e*BANK_W+:BANK_W]);
            sel_col   = sel_col | ({COL_W{pick[e]}} & q_col[e*COL_W+:COL_W]);
            sel_tag   = sel_tag | ({TW{pick[e]}} & q_tag[e*TW+:TW]);
            sel_phase = sel_phase | ({PH_W{pick[e]}} & ph2[e*PH_W+:PH_W]);
            sel_ap    = sel_ap | (pick[e] && c_ap[e]);
            sel_rd    = sel_rd | (pick[e] && c_rd[e]);
            sel_miss  = sel_miss | (pick[e] && c_miss[e]);
        end
    end

endmodule
