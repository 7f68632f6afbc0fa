// fl_arb_pick_rr_formal: formal harness for the per-class round robin of fl_arb_pick
// (read with read_slang; the design is seen through its ports only).
//
// Rule (port arbiter page, "Policy"): inside a class, weighted round robin; the
// requester granted last in the class keeps the grant for up to its weight, then the
// next requester above it (wrapping) in that class is taken. A class is an AxQOS level
// with cfg_qos_en. So a grant in one class does not change which requester of another
// class is next in that class.
// Reference: for each of the 16 AxQOS levels, the requester granted last while in that
// level (taken grants only, grant_en high, no urgent request present). With every
// weight 0 or 1 (one grant per turn), aging off (age limit 0: no aged class) and no
// urgent request, the grant must be the first requester of the highest level present
// above that level's last granted requester, wrapping (unconstrained until the level
// has had a grant). Urgent grants move no level's pointer.
// Environment: reset in the first cycle; configuration constant with cfg_qos_en high,
// age limit 0 and weights 0 or 1; requests, QoS values, req_wait, grant_en free;
// urgent flags free (the check is skipped in cycles with an urgent request).
// The same property is concurrent SVA in dv/assertions/fl_arb_pick_chk.sv (r_class_rr).
module fl_arb_pick_rr_formal #(
    parameter integer N    = 3,
    parameter integer PW_W = 2
) (
    input wire              clk,
    input wire              rst,
    input wire [N*PW_W-1:0] cfg_weight,
    input wire [       7:0] cfg_age_limit,
    input wire [     N-1:0] req,
    input wire [     N-1:0] req_urgent,
    input wire [   N*4-1:0] req_qos,
    input wire [     N-1:0] req_wait,
    input wire              grant_en
);

    localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;
    localparam integer LEVELS = 16;
    localparam [N-1:0] ONE_HOT_0 = {{(N - 1) {1'b0}}, 1'b1};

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
        .cfg_qos_en   (1'b1),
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

    reg                      past_valid = 1'b0;
    reg  [     N*PW_W-1:0]   cfg_weight_d;
    reg  [            7:0]   cfg_age_limit_d;
    reg  [LEVELS*IDX_W-1:0]  ptr_reg;
    reg  [     LEVELS-1:0]   ptr_valid_reg;
    reg                      weights_one;
    reg  [            3:0]   top;
    reg  [        N-1:0]     cand;
    reg  [        N-1:0]     expect_gnt;
    reg                      expect_any;
    reg  [      IDX_W-1:0]   top_ptr;
    reg                      top_valid;
    wire                     urgent_any = (req & req_urgent) != {N{1'b0}};
    wire                     grant = gnt_valid && grant_en;

    // Highest level present, its requesters, and the expected grant of its round robin
    // (constant indices only: a variable part-select would put x bits into the model).
    always @* begin : p_ref
        integer k;
        integer j;
        integer l;
        weights_one = 1'b1;
        for (k = 0; k < N; k = k + 1) begin
            if (cfg_weight[k*PW_W+:PW_W] > 1) begin
                weights_one = 1'b0;
            end
        end
        top = 4'd0;
        for (k = 0; k < N; k = k + 1) begin
            if (req[k] && (req_qos[k*4+:4] > top)) begin
                top = req_qos[k*4+:4];
            end
        end
        cand = {N{1'b0}};
        for (k = 0; k < N; k = k + 1) begin
            cand[k] = req[k] && (req_qos[k*4+:4] == top);
        end
        top_ptr   = {IDX_W{1'b0}};
        top_valid = 1'b0;
        for (l = 0; l < LEVELS; l = l + 1) begin
            if (top == l) begin
                top_ptr   = ptr_reg[l*IDX_W+:IDX_W];
                top_valid = ptr_valid_reg[l];
            end
        end
        expect_gnt = {N{1'b0}};
        expect_any = 1'b0;
        for (j = 1; j <= N; j = j + 1) begin
            for (k = 0; k < N; k = k + 1) begin
                if (!expect_any && cand[k] && ((top_ptr + j == k) || (top_ptr + j == k + N))) begin
                    expect_gnt = ONE_HOT_0 << k;
                    expect_any = 1'b1;
                end
            end
        end
    end

    always @(posedge clk) begin
        past_valid      <= 1'b1;
        cfg_weight_d    <= cfg_weight;
        cfg_age_limit_d <= cfg_age_limit;
    end

    // Reference pointers: the requester granted last in each level.
    always @(posedge clk) begin : p_ptr
        integer k;
        integer l;
        if (rst) begin
            ptr_reg       <= {(LEVELS * IDX_W) {1'b0}};
            ptr_valid_reg <= {LEVELS{1'b0}};
        end else if (grant && !urgent_any) begin
            for (k = 0; k < N; k = k + 1) begin
                for (l = 0; l < LEVELS; l = l + 1) begin
                    if (gnt[k] && (req_qos[k*4+:4] == l)) begin
                        ptr_reg[l*IDX_W+:IDX_W] <= k[IDX_W-1:0];
                        ptr_valid_reg[l] <= 1'b1;
                    end
                end
            end
        end
    end

    // Environment
    always @* begin
        if (!past_valid) begin
            m_reset : assume (rst);
        end
        if (past_valid) begin
            m_cfg_weight_const : assume (cfg_weight == cfg_weight_d);
            m_cfg_age_const : assume (cfg_age_limit == cfg_age_limit_d);
        end
        m_age_off : assume (cfg_age_limit == 8'd0);
        m_weights_one : assume (weights_one);
    end

    // Property (checked out of reset)
    always @* begin
        if (past_valid && !rst && !urgent_any && (req != {N{1'b0}}) && top_valid) begin
            a_class_rr : assert (gnt == expect_gnt);
        end
    end

    // Reachability: a grant of level 0 among several requesters of that level, its
    // pointer set, right after a taken grant of a higher level.
    reg [3:0] prev_top_reg;
    always @(posedge clk) begin
        if (rst) begin
            prev_top_reg <= 4'd0;
        end else if (grant && !urgent_any) begin
            prev_top_reg <= top;
        end
    end
    always @* begin
        if (past_valid && !rst) begin
            c_low_after_high :
            cover (grant && !urgent_any && (top == 4'd0) && (prev_top_reg != 4'd0) &&
                   ptr_valid_reg[0] && (cand != expect_gnt));
        end
    end

endmodule
