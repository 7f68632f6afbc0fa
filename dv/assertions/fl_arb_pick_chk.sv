// fl_arb_pick_chk: bound checker for fl_arb_pick (one direction of the port arbiter).
//
// Grant: one-hot or zero, only to a requester, present whenever a request is,
// gnt_valid and gnt_idx consistent with gnt; an urgent request wins over every
// other; a grant not taken (grant_en low) does not move while the requests and
// the configuration stay. Aging: with a non-zero age limit L, a requester sees at
// most L + N - 2 taken grants of the classes below urgent to others in the cycles
// it requests, counted since it last had neither a request nor a wait (req_wait) or
// was granted: a cycle with req_wait and no request keeps the count; urgent grants
// are not counted; the count restarts when the configuration changes.
// Policy state (also proved, as lemmas of the same formal proof): every pointer
// index is below N; nothing is aged one cycle after aging is disabled; a requester
// not aged has a count below L once it has been idle or granted since the last
// change of L; the aging count of a requester is within its refusal count; the
// aging order is transitive on the aged requesters; once a requester is aged, its
// refusal count plus the aged requesters that aged before it is at most L + N - 2.
// Per-class round robin (r_class_rr, also proved: dv/formal/fl_arb_pick, tasks rr_*):
// with cfg_qos_en, aging off (age limit 0), every weight 0 or 1 and no urgent
// request, the grant is the first requester of the highest AxQOS level present above
// the requester granted last in that level (wrapping); a grant in another level or an
// urgent grant does not change it. Checked once the level has had a taken grant since
// reset or the last change of the configuration.
module fl_arb_pick_chk #(
    parameter integer N    = 7,
    parameter integer PW_W = 4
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
    input wire [                           N-1:0] gnt,
    input wire                                    gnt_valid,
    input wire [((N > 1) ? $clog2(N) : 1) - 1:0] gnt_idx,
    // policy state of the bound instance
    input wire [ 16*((N > 1) ? $clog2(N) : 1)-1:0] q_idx_reg,
    input wire [((N > 1) ? $clog2(N) : 1) - 1:0] u_idx_reg,
    input wire [                           N*N-1:0] aged_before,
    input wire [                           N-1:0] aged_reg,
    input wire [                         N*8-1:0] age_cnt_reg
);

    logic       grant;
    logic       urgent_any;
    int         wait_max;
    int         wait_grants   [N];
    logic [N-1:0] settled;
    assign grant      = gnt_valid && grant_en;
    assign urgent_any = (req & req_urgent) != '0;
    assign wait_max   = int'(cfg_age_limit) + N - 2;

    // A change of the configuration restarts the aging counts and skips the checks
    // of that cycle (the bound assumes a fixed limit); settled[k]: requester k was idle
    // or granted since the last change of the age limit.
    logic [N*PW_W-1:0] cfg_weight_d;
    logic              cfg_qos_en_d;
    logic [       7:0] cfg_age_limit_d;
    logic              age_steady;
    logic              cfg_steady;
    logic              cfg_off;

    assign age_steady = cfg_age_limit == cfg_age_limit_d;
    assign cfg_steady = age_steady && cfg_weight == cfg_weight_d && cfg_qos_en == cfg_qos_en_d;
    assign cfg_off    = rst || !cfg_steady;

    always_ff @(posedge clk) begin
        cfg_weight_d    <= cfg_weight;
        cfg_qos_en_d    <= cfg_qos_en;
        cfg_age_limit_d <= cfg_age_limit;
        for (int k = 0; k < N; k++) begin
            if (rst || (!req[k] && !req_wait[k]) || (grant && gnt[k]) || cfg_age_limit == 8'd0 ||
                !cfg_steady) begin
                wait_grants[k] <= 0;
            end else if (req[k] && grant && !urgent_any) begin
                wait_grants[k] <= wait_grants[k] + 1;
            end
            if (rst || (!req[k] && !req_wait[k]) || (grant && gnt[k])) begin
                settled[k] <= age_steady;
            end else if (!age_steady) begin
                settled[k] <= 1'b0;
            end
        end
    end

    localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;
    logic idx_ok;
    logic order_trans;

    always_comb begin
        idx_ok = int'(u_idx_reg) < N;
        for (int c = 0; c < 16; c++) begin
            if (int'(q_idx_reg[c*IDX_W+:IDX_W]) >= N) begin
                idx_ok = 1'b0;
            end
        end
        order_trans = 1'b1;
        for (int i = 0; i < N; i++) begin
            for (int j = 0; j < N; j++) begin
                for (int k = 0; k < N; k++) begin
                    if (i != j && j != k && i != k && aged_reg[i] && aged_reg[j] && aged_reg[k]
                        && aged_before[j*N+i] && aged_before[k*N+j] && !aged_before[k*N+i])
                    begin
                        order_trans = 1'b0;
                    end
                end
            end
        end
    end

    a_gnt_onehot :
    assert property (@(posedge clk) disable iff (rst) $onehot0(gnt))
    else $error("fl_arb_pick_chk: gnt not one-hot");
    a_gnt_to_req :
    assert property (@(posedge clk) disable iff (rst) (gnt & ~req) == '0)
    else $error("fl_arb_pick_chk: grant to a non-requester");
    a_gnt_any :
    assert property (@(posedge clk) disable iff (rst) (req != '0) |-> (gnt != '0))
    else $error("fl_arb_pick_chk: requests but no grant");
    a_gnt_valid :
    assert property (@(posedge clk) disable iff (rst) gnt_valid == (gnt != '0))
    else $error("fl_arb_pick_chk: gnt_valid does not match gnt");
    a_gnt_idx :
    assert property (@(posedge clk) disable iff (rst) gnt_valid |-> gnt[gnt_idx])
    else $error("fl_arb_pick_chk: gnt_idx does not match gnt");
    a_urgent_first :
    assert property (@(posedge clk) disable iff (rst) urgent_any |-> (gnt & req_urgent) != '0)
    else $error("fl_arb_pick_chk: urgent request passed over");
    a_hold :
    assert property (@(posedge clk) disable iff (rst) gnt_valid && !grant_en |=> !$stable(
        req
    ) || !$stable(
        req_urgent
    ) || !$stable(
        req_qos
    ) || !$stable(
        cfg_weight
    ) || !$stable(
        cfg_qos_en
    ) || !$stable(
        cfg_age_limit
    ) || $stable(
        gnt
    ))
    else $error("fl_arb_pick_chk: grant moved without being taken");

    l_idx_range :
    assert property (@(posedge clk) disable iff (rst) idx_ok)
    else $error("fl_arb_pick_chk: round-robin index out of range");
    l_order_trans :
    assert property (@(posedge clk) disable iff (rst) order_trans)
    else $error("fl_arb_pick_chk: aging order not transitive on the aged requesters");
    l_aged_en :
    assert property (@(posedge clk) disable iff (rst) $past(
        cfg_age_limit
    ) == 8'd0 |-> aged_reg == '0)
    else $error("fl_arb_pick_chk: aged requester with aging disabled");

    genvar gk;
    generate
        for (gk = 0; gk < N; gk++) begin : g_req
            wire [7:0] cnt = age_cnt_reg[gk*8+:8];
            int        ahead;
            always_comb begin
                ahead = 0;
                for (int j = 0; j < N; j++) begin
                    if (j != gk && aged_reg[j] && aged_before[gk*N+j]) begin
                        ahead = ahead + 1;
                    end
                end
            end

            a_no_starve :
            assert property (@(posedge clk) disable iff (cfg_off) wait_grants[gk] <= wait_max)
            else
                $error(
                    "fl_arb_pick_chk: requester %0d passed over %0d times (limit %0d)",
                    gk,
                    wait_grants[gk],
                    wait_max
                );
            l_age_below :
            assert property (@(posedge clk) disable iff (cfg_off)
                settled[gk] && cfg_age_limit != 8'd0 && !aged_reg[gk] |->
                cnt < cfg_age_limit)
            else $error("fl_arb_pick_chk: requester %0d not aged after %0d refusals", gk, cnt);
            l_wait_cnt :
            assert property (@(posedge clk) disable iff (cfg_off)
                !aged_reg[gk] |-> wait_grants[gk] <= int'(cnt))
            else $error("fl_arb_pick_chk: requester %0d aging count below its refusals", gk);
            l_wait_aged :
            assert property (@(posedge clk) disable iff (cfg_off)
                aged_reg[gk] |-> wait_grants[gk] + ahead <= wait_max)
            else $error("fl_arb_pick_chk: aged requester %0d behind too many aged ones", gk);
        end
    endgenerate

    // Per-class round robin: the requester granted last in each AxQOS level (taken
    // grants without an urgent request), from the ports of the pick only.
    localparam integer RR_IDX_W = (N > 1) ? $clog2(N) : 1;
    logic [RR_IDX_W-1:0] rr_ptr       [16];
    logic [        15:0] rr_ptr_valid;
    logic [         3:0] rr_top;
    logic [       N-1:0] rr_cand;
    logic [       N-1:0] rr_expect;
    logic                rr_weights_one;
    logic                rr_check;

    always_comb begin
        rr_weights_one = 1'b1;
        rr_top         = '0;
        for (int k = 0; k < N; k++) begin
            if (cfg_weight[k*PW_W+:PW_W] > 1) begin
                rr_weights_one = 1'b0;
            end
            if (req[k] && req_qos[k*4+:4] > rr_top) begin
                rr_top = req_qos[k*4+:4];
            end
        end
        for (int k = 0; k < N; k++) begin
            rr_cand[k] = req[k] && req_qos[k*4+:4] == rr_top;
        end
        rr_expect = '0;
        for (int j = N; j >= 1; j--) begin
            if (rr_cand[(int'(rr_ptr[rr_top])+j)%N]) begin
                rr_expect = N'(1) << ((int'(rr_ptr[rr_top]) + j) % N);
            end
        end
        rr_check = cfg_steady && cfg_qos_en && cfg_age_limit == 8'd0 && rr_weights_one &&
            !urgent_any && req != '0 && rr_ptr_valid[rr_top];
    end

    always_ff @(posedge clk) begin
        if (rst || !cfg_steady) begin
            rr_ptr_valid <= '0;
        end else if (grant && !urgent_any) begin
            for (int k = 0; k < N; k++) begin
                if (gnt[k]) begin
                    rr_ptr[req_qos[k*4+:4]]       <= RR_IDX_W'(k);
                    rr_ptr_valid[req_qos[k*4+:4]] <= 1'b1;
                end
            end
        end
    end

    r_class_rr :
    assert property (@(posedge clk) disable iff (rst) rr_check |-> gnt == rr_expect)
    else
        $error(
            "fl_arb_pick_chk: AxQOS level %0d grant %b, its round robin gives %b",
            rr_top,
            gnt,
            rr_expect
        );

endmodule
