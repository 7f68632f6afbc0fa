// fl_arb_pick_formal: formal harness for fl_arb_pick (read with read_slang).
//
// Environment: reset in the first cycle; the configuration (weights, QoS enable,
// age limit) is held constant; requests, urgent flags, QoS values, req_wait and
// grant_en are free. watch is an arbitrary requester index, held constant
// (read_slang does not honour the anyconst attribute, so it is a free input with a
// stability assumption).
// Properties: gnt is one-hot or zero, only to a requester, present whenever a
// request is, gnt_valid and gnt_idx consistent with gnt; an urgent request wins
// over every other; a grant not taken (grant_en low) does not move: with the same
// requests in the next cycle the same requester is offered. Aging: with a non-zero
// age limit L, requester watch sees at most L + N - 2 taken grants of the classes
// below urgent to others in the cycles it requests, counted from the cycle it last
// had neither a request nor a wait (req_wait) or was granted: a cycle with req_wait
// and no request keeps the count, whatever is granted then; urgent grants are not
// counted.
// Lemmas on the policy state (proved with the properties, they make the induction
// short): every pointer index is below N; nothing is aged with aging off; a
// requester not aged has a count below L, and the watch count does not exceed it;
// the aging order is transitive on the aged requesters; once watch is aged, its
// count plus the aged requesters that aged before it is at most L + N - 2. The
// same properties and lemmas are concurrent SVA in dv/assertions/fl_arb_pick_chk.sv.
module fl_arb_pick_formal #(
    parameter integer N    = 3,
    parameter integer PW_W = 2
) (
    input wire                                    clk,
    input wire                                    rst,
    input wire [                      N*PW_W-1:0] cfg_weight,
    input wire                                    cfg_qos_en,
    input wire [                             7:0] cfg_age_limit,
    input wire [                           N-1:0] req,
    input wire [                           N-1:0] req_urgent,
    input wire [                         N*4-1:0] req_qos,
    input wire [                           N-1:0] req_wait,
    input wire                                    grant_en,
    input wire [((N > 1) ? $clog2(N) : 1) - 1:0] watch
);

    localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;
    localparam integer WAIT_W = 10;
    localparam integer N_I = N;
    localparam [IDX_W:0] N_VAL = N_I[IDX_W:0];
    localparam [WAIT_W-1:0] WAIT_ONE = {{(WAIT_W - 1) {1'b0}}, 1'b1};
    localparam [WAIT_W-1:0] WAIT_SAT = {WAIT_W{1'b1}};
    localparam [WAIT_W-1:0] N_M2 = N_I - 2;
    localparam integer AGE_W = 8;

    wire [    N-1:0] gnt;
    wire             gnt_valid;
    wire [IDX_W-1:0] gnt_idx;

    fl_arb_pick #(
        .N   (N),
        .PW_W(PW_W)
    ) u_dut (
        .clk          (clk),
        .rst          (rst),
        .cfg_weight   (cfg_weight),
        .cfg_qos_en   (cfg_qos_en),
        .cfg_age_limit(cfg_age_limit),
        .req          (req),
        .req_urgent   (req_urgent),
        .req_qos      (req_qos),
        .req_wait     (req_wait),
        .grant_en     (grant_en),
        .gnt          (gnt),
        .gnt_valid    (gnt_valid),
        .gnt_idx      (gnt_idx)
    );

    reg                past_valid = 1'b0;
    reg                rst_d;
    reg [  N*PW_W-1:0] cfg_weight_d;
    reg                cfg_qos_en_d;
    reg [         7:0] cfg_age_limit_d;
    reg [IDX_W-1:0]    watch_d;
    reg                held_d;
    reg [       N-1:0] req_d;
    reg [       N-1:0] req_urgent_d;
    reg [     N*4-1:0] req_qos_d;
    reg [       N-1:0] gnt_d;
    reg [WAIT_W-1:0]   wait_grants;
    wire               grant;
    wire               urgent_any;
    wire [WAIT_W-1:0]  wait_max;

    assign grant      = gnt_valid && grant_en;
    assign urgent_any = (req & req_urgent) != {N{1'b0}};
    assign wait_max   = {{(WAIT_W - 8) {1'b0}}, cfg_age_limit} + N_M2;

    // Policy state of the design (lemmas).
    localparam integer NCLASS = 16;
    localparam [WAIT_W-1:0] N_ONE = {{(WAIT_W - 1) {1'b0}}, 1'b1};
    wire [NCLASS*IDX_W-1:0] q_idx = u_dut.q_idx_reg;
    wire [IDX_W-1:0]   u_idx = u_dut.u_idx_reg;
    wire [N-1:0]       aged = u_dut.aged_reg;
    wire [N*AGE_W-1:0] age_cnt = u_dut.age_cnt_reg;
    wire [N*N-1:0]     aged_bef = u_dut.aged_before;  // [k*N + j]: j aged before k
    reg                idx_ok;
    reg                age_below;
    reg                order_trans;
    reg  [AGE_W-1:0]   watch_cnt;
    reg  [WAIT_W-1:0]  watch_ahead;

    always @* begin : p_lemma_ref
        integer c;
        integer i;
        integer j;
        integer k;
        idx_ok = {1'b0, u_idx} < N_VAL;
        for (c = 0; c < NCLASS; c = c + 1) begin
            if ({1'b0, q_idx[c*IDX_W+:IDX_W]} >= N_VAL) begin
                idx_ok = 1'b0;
            end
        end
        age_below = 1'b1;
        watch_cnt = {AGE_W{1'b0}};
        watch_ahead = {WAIT_W{1'b0}};
        for (k = 0; k < N; k = k + 1) begin
            if (!aged[k] && (age_cnt[k*AGE_W+:AGE_W] >= cfg_age_limit)) begin
                age_below = 1'b0;
            end
            if (k == watch) begin
                watch_cnt = age_cnt[k*AGE_W+:AGE_W];
            end
            if (k != watch && aged[k] && aged_bef[watch*N+k]) begin
                watch_ahead = watch_ahead + N_ONE;
            end
        end
        order_trans = 1'b1;
        for (i = 0; i < N; i = i + 1) begin
            for (j = 0; j < N; j = j + 1) begin
                for (k = 0; k < N; k = k + 1) begin
                    if (i != j && j != k && i != k && aged[i] && aged[j] && aged[k] &&
                        aged_bef[j*N+i] && aged_bef[k*N+j] && !aged_bef[k*N+i]) begin
                        order_trans = 1'b0;
                    end
                end
            end
        end
    end

    always @(posedge clk) begin
        past_valid      <= 1'b1;
        rst_d           <= rst;
        cfg_weight_d    <= cfg_weight;
        cfg_qos_en_d    <= cfg_qos_en;
        cfg_age_limit_d <= cfg_age_limit;
        watch_d         <= watch;
        held_d          <= gnt_valid && !grant_en;
        req_d           <= req;
        req_urgent_d    <= req_urgent;
        req_qos_d       <= req_qos;
        gnt_d           <= gnt;
    end

    // Taken grants to others in the cycles watch requests, kept while it only waits.
    always @(posedge clk) begin
        if (rst || (!req[watch] && !req_wait[watch]) || (grant && gnt[watch]) ||
            (cfg_age_limit == 8'd0)) begin
            wait_grants <= {WAIT_W{1'b0}};
        end else if (req[watch] && grant && !urgent_any && (wait_grants != WAIT_SAT)) begin
            wait_grants <= wait_grants + WAIT_ONE;
        end
    end

    // Environment
    always @* begin
        if (!past_valid) begin
            m_reset : assume (rst);
        end
        if (past_valid) begin
            m_watch_const : assume (watch == watch_d);
            m_cfg_weight_const : assume (cfg_weight == cfg_weight_d);
            m_cfg_qos_en_const : assume (cfg_qos_en == cfg_qos_en_d);
            m_cfg_age_const : assume (cfg_age_limit == cfg_age_limit_d);
        end
        m_watch_range : assume ({1'b0, watch} < N_VAL);
    end

    // Properties (checked out of reset)
    always @* begin
        if (past_valid && !rst) begin
            a_gnt_onehot : assert ((gnt & (gnt - 1'b1)) == {N{1'b0}});
            a_gnt_to_req : assert ((gnt & ~req) == {N{1'b0}});
            a_gnt_any : assert ((req == {N{1'b0}}) || (gnt != {N{1'b0}}));
            a_gnt_valid : assert (gnt_valid == (gnt != {N{1'b0}}));
            a_gnt_idx : assert (!gnt_valid || gnt[gnt_idx]);
            a_urgent_first : assert (!urgent_any || ((gnt & req_urgent) != {N{1'b0}}));
            a_no_starve : assert (wait_grants <= wait_max);
            l_idx_range : assert (idx_ok);
            l_aged_en : assert ((cfg_age_limit != 8'd0) || (aged == {N{1'b0}}));
            l_age_below : assert ((cfg_age_limit == 8'd0) || age_below);
            l_wait_cnt : assert (aged[watch] || (wait_grants <= {2'b00, watch_cnt}));
            l_order_trans : assert (order_trans);
            l_wait_aged : assert (!aged[watch] || (wait_grants + watch_ahead <= wait_max));
        end
        if (past_valid && !rst && !rst_d && held_d && (req == req_d) &&
            (req_urgent == req_urgent_d) && (req_qos == req_qos_d)) begin
            a_hold : assert (gnt == gnt_d);
        end
    end

    // Reachability: the aging bound is tight.
    always @* begin
        if (past_valid && !rst) begin
            c_wait_max : cover ((cfg_age_limit != 8'd0) && (wait_grants == wait_max));
        end
    end

endmodule
