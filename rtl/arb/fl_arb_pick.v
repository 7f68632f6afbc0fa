// fl_arb_pick: one direction of the port arbiter over N requesters: urgent first, then aged
// requesters (oldest aging first), then (cfg_qos_en) the highest AXI QoS class, then weighted
// round robin inside the class.
// Combinational: gnt (one-hot, not gated by grant_en), gnt_valid (= |req) and gnt_idx. A grant
// is taken when gnt_valid && grant_en; the policy state moves only then, in the next cycle.
// Round robin: each class has its own pointer (the last granted index, its run count and a
// "one more" flag): the urgent class, and each of the 16 AxQOS levels (with cfg_qos_en off
// every requester is in level 0). A grant moves only the pointer of its class. The last
// granted requester keeps the grant for up to cfg_weight[k] (0 counts as 1) consecutive grants
// of its class; then the next requester above it (wrapping) is taken. Aged requesters are
// served in the order they aged (an age matrix over the requesters; aged in the same grant:
// lowest index first). Aging: the count of a requester goes up at each taken grant of the
// classes below urgent to another requester while it requests; it is kept while it waits
// (req_wait high, req low: a credit, a regulator or an admission limit holds it), and cleared
// when it is granted or has neither; it is aged at cfg_age_limit (0 disables aging).
// Storage: an index per class, not one-hot and above masks (16 x IDX_W flops, not 16 x 2N);
// each requester muxes the index of its own level by its AxQOS and decodes it, in parallel
// with the top-class search, so the picks get their masks no later than with registered ones.
// No serial scan: a 16-class suffix OR for the QoS maximum, two fl_arb_prio picks, one
// age-matrix pick (an AND-OR per requester), an OR of the aged and round-robin grants.
module fl_arb_pick #(
    parameter integer N    = 7,
    parameter integer PW_W = 4
) (
    input  wire                                    clk,
    input  wire                                    rst,
    // ---------------------------------------------------------------- configuration
    input  wire [                      N*PW_W-1:0] cfg_weight,
    input  wire                                    cfg_qos_en,
    input  wire [                             7:0] cfg_age_limit,
    // ---------------------------------------------------------------- requests
    input  wire [                           N-1:0] req,
    input  wire [                           N-1:0] req_urgent,
    input  wire [                         N*4-1:0] req_qos,
    input  wire [                           N-1:0] req_wait,
    // ---------------------------------------------------------------- grant
    input  wire                                    grant_en,
    output wire [                           N-1:0] gnt,
    output wire                                    gnt_valid,
    output wire [((N > 1) ? $clog2(N) : 1) - 1:0] gnt_idx
);

    localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;
    localparam integer QOS_W = 4;
    localparam integer NCLASS = 1 << QOS_W;
    localparam integer AGE_W = 8;
    localparam integer N_LAST_I = N - 1;
    localparam [IDX_W-1:0] IDX_LAST = N_LAST_I[IDX_W-1:0];
    localparam [PW_W-1:0] RUN_ONE = {{(PW_W - 1) {1'b0}}, 1'b1};
    localparam [AGE_W-1:0] AGE_ONE = {{(AGE_W - 1) {1'b0}}, 1'b1};
    localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
    localparam [NCLASS-1:0] CLASS_0 = {{(NCLASS - 1) {1'b0}}, 1'b1};

    initial begin
        if (N < 2 || N > 16) begin
            $error("fl_arb_pick: N must be 2..16 (%m)");
            $finish;
        end
        if (PW_W < 1 || PW_W > 8) begin
            $error("fl_arb_pick: PW_W must be 1..8 (%m)");
            $finish;
        end
    end

    // ------------------------------------------------------------------ state
    // Round-robin pointer per QoS level (q_*) and of the urgent class (u_*): the requester
    // granted last in the class (N - 1 after reset, so the first grant goes to the lowest
    // requester), its consecutive grants and whether it may take one more.
    reg  [NCLASS*IDX_W-1:0] q_idx_reg;
    reg  [ NCLASS*PW_W-1:0] q_run_cnt_reg;
    reg  [      NCLASS-1:0] q_run_more_reg;
    reg  [       IDX_W-1:0] u_idx_reg;
    reg  [        PW_W-1:0] u_run_cnt_reg;
    reg                     u_run_more_reg;
    reg  [     N*AGE_W-1:0] age_cnt_reg;  // grants to others while requesting, per requester
    reg  [           N-1:0] aged_reg;  // requester has reached the age limit

    reg  [NCLASS*IDX_W-1:0] q_idx_next;
    reg  [ NCLASS*PW_W-1:0] q_run_cnt_next;
    reg  [      NCLASS-1:0] q_run_more_next;
    reg  [       IDX_W-1:0] u_idx_next;
    reg  [        PW_W-1:0] u_run_cnt_next;
    reg                     u_run_more_next;
    reg  [     N*AGE_W-1:0] age_cnt_next;
    reg  [           N-1:0] aged_next;

    // aged_before[k*N + j]: requester j aged before requester k (valid while both are aged).
    wire [         N*N-1:0] aged_before;

    wire                    grant = gnt_valid && grant_en;

    // ------------------------------------------------------------------ highest QoS class
    // class_present[c]: some requester asks with QoS c. above_present[c]: some requester asks
    // with a QoS above c. A requester is in the top class when nobody asks above its QoS.
    reg  [      NCLASS-1:0] class_present;
    wire [      NCLASS-1:0] class_rev;
    wire [      NCLASS-1:0] class_rev_or;
    wire [      NCLASS-1:0] above_present;
    reg  [           N-1:0] top_class;

    always @* begin : p_class_present
        integer k;
        class_present = {NCLASS{1'b0}};
        for (k = 0; k < N; k = k + 1) begin
            if (req[k]) begin
                class_present[req_qos[k*QOS_W+:QOS_W]] = 1'b1;
            end
        end
    end

    genvar gc;
    generate
        for (gc = 0; gc < NCLASS; gc = gc + 1) begin : g_class_rev
            assign class_rev[gc] = class_present[NCLASS-1-gc];
        end
    endgenerate

    // class_rev_or[i] = |class_present[NCLASS-1 : NCLASS-1-i]
    fl_prefix_or #(
        .N(NCLASS)
    ) u_class_or (
        .in (class_rev),
        .out(class_rev_or)
    );

    generate
        for (gc = 0; gc < NCLASS; gc = gc + 1) begin : g_above
            if (gc == NCLASS - 1) begin : g_top
                assign above_present[gc] = 1'b0;
            end else begin : g_below
                assign above_present[gc] = class_rev_or[NCLASS-2-gc];
            end
        end
    endgenerate

    always @* begin : p_top_class
        integer k;
        for (k = 0; k < N; k = k + 1) begin
            top_class[k] = req[k] && !above_present[req_qos[k*QOS_W+:QOS_W]];
        end
    end

    // One-hot of the round-robin class below urgent: the top QoS level, or level 0 without
    // cfg_qos_en (zero when nothing requests).
    wire [NCLASS-1:0] q_sel = cfg_qos_en ? (class_present & ~above_present) : CLASS_0;

    // ------------------------------------------------------------------ candidate class
    wire [     N-1:0] urgent_req = req & req_urgent;
    wire              urgent_any = urgent_req != {N{1'b0}};
    wire [     N-1:0] aged_req = req & aged_reg;
    wire              aged_any = aged_req != {N{1'b0}};
    wire              use_aged = aged_any && !urgent_any;
    // With aged requesters (and no urgent one) the round robin gets no candidate, so the two
    // grants are ORed at the end (no mux after the picks).
    wire [     N-1:0] rr_cand = use_aged ? {N{1'b0}} :
        (urgent_any ? urgent_req : (cfg_qos_en ? top_class : req));

    // ------------------------------------------------------------------ class pointer
    // Masks of the chosen class's pointer, per requester: requester k reads the pointer of
    // its own QoS level (a 16:1 mux by req_qos[k], an input, so the masks are ready before the
    // top class is known; only members of the top class reach the picks); the urgent class's
    // masks are decoded from its register. cls_last[k]: k is the last granted of its class;
    // cls_above_last[k]: k is above it; cls_more[k]: that requester may take one more grant.
    reg  [N-1:0] cls_last;
    reg  [N-1:0] cls_above_last;
    reg  [N-1:0] cls_more;

    always @* begin : p_cls_masks
        integer k;
        integer c;
        reg [QOS_W-1:0] lvl;
        reg [IDX_W-1:0] lvl_idx;
        reg             lvl_more;
        reg [IDX_W-1:0] own_idx;
        for (k = 0; k < N; k = k + 1) begin
            lvl      = cfg_qos_en ? req_qos[k*QOS_W+:QOS_W] : {QOS_W{1'b0}};
            lvl_idx  = {IDX_W{1'b0}};
            lvl_more = 1'b0;
            for (c = 0; c < NCLASS; c = c + 1) begin
                if (lvl == c[QOS_W-1:0]) begin
                    lvl_idx  = q_idx_reg[c*IDX_W+:IDX_W];
                    lvl_more = q_run_more_reg[c];
                end
            end
            own_idx           = urgent_any ? u_idx_reg : lvl_idx;
            cls_last[k]       = own_idx == k[IDX_W-1:0];
            cls_above_last[k] = own_idx < k[IDX_W-1:0];
            cls_more[k]       = urgent_any ? u_run_more_reg : lvl_more;
        end
    end

    // Run count of the chosen class, for the next state only (off the grant path).
    reg [PW_W-1:0] q_sel_run_cnt;

    always @* begin : p_q_sel_run_cnt
        integer c;
        q_sel_run_cnt = {PW_W{1'b0}};
        for (c = 0; c < NCLASS; c = c + 1) begin
            q_sel_run_cnt = q_sel_run_cnt | ({PW_W{q_sel[c]}} & q_run_cnt_reg[c*PW_W+:PW_W]);
        end
    end

    wire [PW_W-1:0] cls_run_cnt = urgent_any ? u_run_cnt_reg : q_sel_run_cnt;

    // ------------------------------------------------------------------ weighted round robin
    wire [    N-1:0] pick_above;
    wire             pick_above_valid;
    wire [    N-1:0] pick_any;
    /* verilator lint_off UNUSEDSIGNAL */
    wire             pick_any_valid;  // gnt_valid is |req (the round robin may have no candidate)
    /* verilator lint_on UNUSEDSIGNAL */
    wire [IDX_W-1:0] pick_above_idx;
    wire [IDX_W-1:0] pick_any_idx;
    // The candidates are one class, so at most one of them is its class's last granted.
    wire [    N-1:0] run_vec = rr_cand & cls_last & cls_more;
    wire             run_continue = run_vec != {N{1'b0}};
    wire [IDX_W-1:0] run_idx;
    /* verilator lint_off UNUSEDSIGNAL */
    wire             run_idx_valid;  // = run_continue
    /* verilator lint_on UNUSEDSIGNAL */

    fl_onehot_enc #(
        .N(N)
    ) u_run_enc (
        .onehot(run_vec),
        .idx   (run_idx),
        .valid (run_idx_valid)
    );

    fl_arb_prio #(
        .N(N)
    ) u_pick_above (
        .req      (rr_cand & cls_above_last),
        .gnt      (pick_above),
        .gnt_valid(pick_above_valid),
        .gnt_idx  (pick_above_idx)
    );

    fl_arb_prio #(
        .N(N)
    ) u_pick_any (
        .req      (rr_cand),
        .gnt      (pick_any),
        .gnt_valid(pick_any_valid),
        .gnt_idx  (pick_any_idx)
    );

    wire [N-1:0] rr_gnt = run_continue ? run_vec : (pick_above_valid ? pick_above : pick_any);
    wire [IDX_W-1:0] rr_gnt_idx = run_continue ? run_idx :
        (pick_above_valid ? pick_above_idx : pick_any_idx);

    // ------------------------------------------------------------------ aged pick
    // The aged requester that aged before every other aged requester (aged_before is a
    // total order on the aged requesters, so the pick is one-hot).
    reg  [    N-1:0] aged_pick;
    wire [    N-1:0] aged_gnt = aged_pick & {N{use_aged}};
    wire [IDX_W-1:0] aged_gnt_idx;
    /* verilator lint_off UNUSEDSIGNAL */
    wire             aged_pick_valid;  // = use_aged
    /* verilator lint_on UNUSEDSIGNAL */

    always @* begin : p_aged_pick
        integer k;
        for (k = 0; k < N; k = k + 1) begin
            aged_pick[k] = aged_req[k] && ((aged_req & aged_before[k*N+:N]) == {N{1'b0}});
        end
    end

    fl_onehot_enc #(
        .N(N)
    ) u_aged_enc (
        .onehot(aged_gnt),
        .idx   (aged_gnt_idx),
        .valid (aged_pick_valid)
    );

    assign gnt       = aged_gnt | rr_gnt;
    assign gnt_idx   = aged_gnt_idx | rr_gnt_idx;
    assign gnt_valid = req != {N{1'b0}};

    // ------------------------------------------------------------------ pointer and run count
    reg [PW_W-1:0] gnt_weight;

    always @* begin : p_gnt_weight
        integer k;
        gnt_weight = {PW_W{1'b0}};
        for (k = 0; k < N; k = k + 1) begin
            gnt_weight = gnt_weight | ({PW_W{gnt[k]}} & cfg_weight[k*PW_W+:PW_W]);
        end
    end

    // The granted class's pointer moves; a weight of 0 counts as 1 (the run count after a
    // grant is at least 1, so the compare is false). An aged grant moves no pointer.
    wire [PW_W-1:0] cls_run_cnt_next = run_continue ? cls_run_cnt + RUN_ONE : RUN_ONE;
    wire            cls_run_more_next = cls_run_cnt_next < gnt_weight;
    wire            rr_grant = grant && !use_aged;

    always @* begin : p_u_pointer_next
        u_idx_next      = u_idx_reg;
        u_run_cnt_next  = u_run_cnt_reg;
        u_run_more_next = u_run_more_reg;
        if (rr_grant && urgent_any) begin
            u_idx_next      = gnt_idx;
            u_run_cnt_next  = cls_run_cnt_next;
            u_run_more_next = cls_run_more_next;
        end
    end

    always @* begin : p_q_pointer_next
        integer c;
        q_idx_next      = q_idx_reg;
        q_run_cnt_next  = q_run_cnt_reg;
        q_run_more_next = q_run_more_reg;
        for (c = 0; c < NCLASS; c = c + 1) begin
            if (rr_grant && !urgent_any && q_sel[c]) begin
                q_idx_next[c*IDX_W+:IDX_W]   = gnt_idx;
                q_run_cnt_next[c*PW_W+:PW_W] = cls_run_cnt_next;
                q_run_more_next[c]           = cls_run_more_next;
            end
        end
    end

    // ------------------------------------------------------------------ aging
    wire age_en = cfg_age_limit != {AGE_W{1'b0}};

    always @* begin : p_age_next
        integer k;
        reg [AGE_W-1:0] cnt;
        reg             granted;
        reg             refused;
        reg             reach;
        reg             keep;
        age_cnt_next = age_cnt_reg;
        aged_next    = aged_reg;
        for (k = 0; k < N; k = k + 1) begin
            cnt     = age_cnt_reg[k*AGE_W+:AGE_W];
            granted = grant && gnt[k];
            refused = grant && !urgent_any && req[k] && !gnt[k];
            keep    = req_wait[k] && !req[k];
            // This refusal is number cnt + 1: the limit is reached when cnt + 1 >= limit.
            reach   = ({1'b0, cnt} + {1'b0, AGE_ONE}) >= {1'b0, cfg_age_limit};
            if (keep) begin
                age_cnt_next[k*AGE_W+:AGE_W] = cnt;
            end else if (!req[k] || granted) begin
                age_cnt_next[k*AGE_W+:AGE_W] = {AGE_W{1'b0}};
            end else if (refused && cnt != AGE_MAX) begin
                age_cnt_next[k*AGE_W+:AGE_W] = cnt + AGE_ONE;
            end
            aged_next[k] = age_en && ((keep && aged_reg[k]) ||
                                      (req[k] && !granted && (aged_reg[k] || (refused && reach))));
        end
    end

    // ------------------------------------------------------------------ aging order
    // One flop per pair j < k: before_reg = 1 when j aged before k. Requesters that become
    // aged in a grant go after every requester aged already, among themselves lowest index
    // first; the bit of a pair moves only when one of the two becomes aged.
    wire [N-1:0] new_aged = aged_next & ~aged_reg;

    genvar gj;
    genvar gk;
    generate
        for (gk = 0; gk < N; gk = gk + 1) begin : g_order_row
            assign aged_before[gk*N+gk] = 1'b0;
            for (gj = 0; gj < gk; gj = gj + 1) begin : g_order_pair
                reg  before_reg;  // requester gj aged before requester gk
                wire before_next = (new_aged[gj] || new_aged[gk]) ? new_aged[gk] : before_reg;

                always @(posedge clk) begin
                    if (rst) begin
                        before_reg <= 1'b1;
                    end else begin
                        before_reg <= before_next;
                    end
                end

                assign aged_before[gk*N+gj] = before_reg;
                assign aged_before[gj*N+gk] = !before_reg;
            end
        end
    endgenerate

    // ------------------------------------------------------------------ registers
    always @(posedge clk) begin
        if (rst) begin
            q_idx_reg      <= {NCLASS{IDX_LAST}};
            q_run_cnt_reg  <= {(NCLASS * PW_W) {1'b0}};
            q_run_more_reg <= {NCLASS{1'b0}};
            u_idx_reg      <= IDX_LAST;
            u_run_cnt_reg  <= {PW_W{1'b0}};
            u_run_more_reg <= 1'b0;
            age_cnt_reg    <= {(N * AGE_W) {1'b0}};
            aged_reg       <= {N{1'b0}};
        end else begin
            q_idx_reg      <= q_idx_next;
            q_run_cnt_reg  <= q_run_cnt_next;
            q_run_more_reg <= q_run_more_next;
            u_idx_reg      <= u_idx_next;
            u_run_cnt_reg  <= u_run_cnt_next;
            u_run_more_reg <= u_run_more_next;
            age_cnt_reg    <= age_cnt_next;
            aged_reg       <= aged_next;
        end
    end

endmodule
