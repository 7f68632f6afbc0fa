// fl_arb_admit_formal: formal harness for fl_arb_admit (read with read_slang).
//
// Port arbiter unit page, "Read admission"; reference counts of the harness's own: lines held
// per requester against its cap (up at its grant, down at its line_done: the line left the
// port's line buffer), lines of a requester presented by the ROB and still in its port's line
// buffer (up at rob_rel, down at line_done), ROB lines free, read-queue
// entries taken (up at a grant that is not DECERR, down at each rdq_rel_dram and rdq_rel_fwd).
// Environment: reset in the first cycle; configuration constant (a cap or reserve changed
// under traffic is outside the unit's contract); at most one grant per cycle, only of an
// admitted request (adm_rd_valid), with a ROB line free (the ROB's allocation offer; a line
// presented in the same cycle is free) and, unless DECERR, a read-queue entry free (the
// read-queue credit); at most one ROB line presented per cycle (DFI datapath unit page, ROB:
// one line released per cycle), of a requester with a line granted and not yet presented;
// line_done of a requester only with one of its lines in the line buffer, which holds four;
// read-queue releases
// only of entries taken.
// Properties: a requester is granted only below its cap and never holds more ROB lines than
// its cap (0 counts as 1); a read that is not urgent is granted only while more ROB lines
// than min(cfg_urgent_rob_rsv, ROB_DEPTH - 1) and more read-queue entries than
// min(cfg_urgent_rdq_rsv, RDQ_DEPTH - 1) are free (never into the reserve); adm_rd_urgent
// only with adm_rd_valid.
// The same properties are concurrent SVA in dv/assertions/fl_arb_admit_chk.sv.
// Strengthening assertions (proved with the properties, for the induction only, so not in the
// bound checker): the unit's counts and flags equal the reference counts and their compares.
module fl_arb_admit_formal #(
    parameter integer NREQ      = 3,
    parameter integer ROB_DEPTH = 8,
    parameter integer RDQ_DEPTH = 4
) (
    input wire              clk,
    input wire              rst,
    input wire [NREQ*8-1:0] cfg_rob_cap,
    input wire [       7:0] cfg_urgent_rob_rsv,
    input wire [       7:0] cfg_urgent_rdq_rsv,
    input wire [  NREQ-1:0] rd_req_valid,
    input wire [  NREQ-1:0] rd_req_urgent,
    input wire [  NREQ-1:0] rd_req_decerr,
    input wire [  NREQ-1:0] rd_req_ready,
    input wire [  NREQ-1:0] rob_rel,
    input wire [  NREQ-1:0] line_done,
    input wire              rdq_rel_dram,
    input wire              rdq_rel_fwd
);

    localparam integer CNT_W = 10;
    localparam integer ROB_DEPTH_I = ROB_DEPTH;
    localparam integer RDQ_DEPTH_I = RDQ_DEPTH;
    localparam [CNT_W-1:0] ROB_FULL = ROB_DEPTH_I[CNT_W-1:0];
    localparam [CNT_W-1:0] RDQ_FULL = RDQ_DEPTH_I[CNT_W-1:0];
    localparam [CNT_W-1:0] ONE = {{CNT_W - 1{1'b0}}, 1'b1};

    wire [NREQ-1:0] adm_rd_valid;
    wire [NREQ-1:0] adm_rd_urgent;

    fl_arb_admit #(
        .NREQ     (NREQ),
        .ROB_DEPTH(ROB_DEPTH),
        .RDQ_DEPTH(RDQ_DEPTH)
    ) u_dut (
        .clk               (clk),
        .rst               (rst),
        .cfg_rob_cap       (cfg_rob_cap),
        .cfg_urgent_rob_rsv(cfg_urgent_rob_rsv),
        .cfg_urgent_rdq_rsv(cfg_urgent_rdq_rsv),
        .rd_req_valid      (rd_req_valid),
        .rd_req_urgent     (rd_req_urgent),
        .rd_req_decerr     (rd_req_decerr),
        .rd_req_ready      (rd_req_ready),
        .rob_rel           (rob_rel),
        .line_done         (line_done),
        .rdq_rel_dram      (rdq_rel_dram),
        .rdq_rel_fwd       (rdq_rel_fwd),
        .adm_rd_valid      (adm_rd_valid),
        .adm_rd_urgent     (adm_rd_urgent)
    );

    reg             past_valid = 1'b0;
    reg [NREQ*8-1:0] cap_prev;
    reg [       7:0] rob_rsv_prev;
    reg [       7:0] rdq_rsv_prev;
    reg [CNT_W-1:0] held      [NREQ];
    reg [CNT_W-1:0] in_rob    [NREQ];
    reg [CNT_W-1:0] in_buf    [NREQ];
    reg [CNT_W-1:0] rob_taken;
    reg [CNT_W-1:0] rdq_taken;

    wire            granted = rd_req_ready != {NREQ{1'b0}};
    wire            rob_released = rob_rel != {NREQ{1'b0}};
    wire            rdq_granted = (rd_req_ready & ~rd_req_decerr) != {NREQ{1'b0}};
    wire            urgent_grant = (rd_req_ready & rd_req_urgent) != {NREQ{1'b0}};
    wire [CNT_W-1:0] rdq_rel_n = {{CNT_W - 1{1'b0}}, rdq_rel_dram} +
        {{CNT_W - 1{1'b0}}, rdq_rel_fwd};
    wire [CNT_W-1:0] rob_rsv = (cfg_urgent_rob_rsv > ROB_DEPTH - 1) ? ROB_FULL - ONE :
        {{CNT_W - 8{1'b0}}, cfg_urgent_rob_rsv};
    wire [CNT_W-1:0] rdq_rsv = (cfg_urgent_rdq_rsv > RDQ_DEPTH - 1) ? RDQ_FULL - ONE :
        {{CNT_W - 8{1'b0}}, cfg_urgent_rdq_rsv};

    integer k;
    always @(posedge clk) begin
        past_valid   <= 1'b1;
        cap_prev     <= cfg_rob_cap;
        rob_rsv_prev <= cfg_urgent_rob_rsv;
        rdq_rsv_prev <= cfg_urgent_rdq_rsv;
        if (rst) begin
            for (k = 0; k < NREQ; k = k + 1) begin
                held[k]   <= {CNT_W{1'b0}};
                in_rob[k] <= {CNT_W{1'b0}};
                in_buf[k] <= {CNT_W{1'b0}};
            end
            rob_taken <= {CNT_W{1'b0}};
            rdq_taken <= {CNT_W{1'b0}};
        end else begin
            for (k = 0; k < NREQ; k = k + 1) begin
                held[k] <= held[k] + {{CNT_W - 1{1'b0}}, rd_req_ready[k]} -
                    {{CNT_W - 1{1'b0}}, line_done[k]};
                in_rob[k] <= in_rob[k] + {{CNT_W - 1{1'b0}}, rd_req_ready[k]} -
                    {{CNT_W - 1{1'b0}}, rob_rel[k]};
                in_buf[k] <= in_buf[k] + {{CNT_W - 1{1'b0}}, rob_rel[k]} -
                    {{CNT_W - 1{1'b0}}, line_done[k]};
            end
            rob_taken <= rob_taken + {{CNT_W - 1{1'b0}}, granted} -
                {{CNT_W - 1{1'b0}}, rob_released};
            rdq_taken <= rdq_taken + {{CNT_W - 1{1'b0}}, rdq_granted} - rdq_rel_n;
        end
    end

    function automatic [CNT_W-1:0] cap_of(input [7:0] c);
        cap_of = (c == 8'd0) ? ONE : {{CNT_W - 8{1'b0}}, c};
    endfunction

    // Environment
    always @* begin
        if (!past_valid) begin
            m_reset : assume (rst);
        end else begin
            m_cfg_const : assume (cfg_rob_cap == cap_prev && cfg_urgent_rob_rsv == rob_rsv_prev &&
                                  cfg_urgent_rdq_rsv == rdq_rsv_prev);
        end
        if (!rst) begin
            m_grant_onehot : assume ((rd_req_ready & (rd_req_ready - 1'b1)) == {NREQ{1'b0}});
            m_grant_admitted : assume ((rd_req_ready & ~adm_rd_valid) == {NREQ{1'b0}});
            m_rel_onehot : assume ((rob_rel & (rob_rel - 1'b1)) == {NREQ{1'b0}});
            m_rdq_rel_held : assume (rdq_rel_n <= rdq_taken);
            m_rob_line_free : assume (!granted ||
                                      rob_taken - {{CNT_W - 1{1'b0}}, rob_released} < ROB_FULL);
            m_rdq_credit : assume (!rdq_granted || rdq_taken < RDQ_FULL);
        end
    end
    genvar gk;
    generate
        for (gk = 0; gk < NREQ; gk = gk + 1) begin : g_env
            always @* begin
                if (!rst) begin
                    m_rel_held : assume (!rob_rel[gk] || in_rob[gk] != {CNT_W{1'b0}});
                    m_done_held : assume (!line_done[gk] || in_buf[gk] != {CNT_W{1'b0}});
                    // The port's line buffer holds four lines (AXI port unit page).
                    m_buf_bound : assume (!rob_rel[gk] ||
                                          in_buf[gk] - {{CNT_W - 1{1'b0}}, line_done[gk]} <
                                          {{CNT_W - 3{1'b0}}, 3'd4});
                end
            end
        end
    endgenerate

    // Properties (out of reset)
    generate
        for (gk = 0; gk < NREQ; gk = gk + 1) begin : g_prop
            always @* begin
                if (past_valid && !rst) begin
                    a_cap : assert (held[gk] <= cap_of(cfg_rob_cap[gk*8+:8]));
                    if (rd_req_ready[gk]) begin
                        a_cap_grant : assert (held[gk] < cap_of(cfg_rob_cap[gk*8+:8]));
                    end
                end
            end
        end
    endgenerate

    always @* begin
        if (past_valid && !rst) begin
            a_urgent_valid : assert ((adm_rd_urgent & ~adm_rd_valid) == {NREQ{1'b0}});
            if (granted && !urgent_grant) begin
                a_rob_rsv : assert (ROB_FULL - rob_taken > rob_rsv);
                a_rdq_rsv : assert (RDQ_FULL - rdq_taken > rdq_rsv);
            end
        end
    end

    // Inductive strengthening: the unit's registered counts and flags equal the harness's
    // reference counts and the compares formed on them, and the reference counts are bounded,
    // so that an induction step starts only from a reachable relation between the two.
    reg [CNT_W-1:0] rob_sum;
    integer j;
    always @* begin
        rob_sum = {CNT_W{1'b0}};
        for (j = 0; j < NREQ; j = j + 1) begin
            rob_sum = rob_sum + in_rob[j];
        end
    end

    generate
        for (gk = 0; gk < NREQ; gk = gk + 1) begin : g_inv
            always @* begin
                if (past_valid && !rst) begin
                    // Unsigned compares of unequal widths: the narrower side is zero-extended.
                    a_held_eq : assert (u_dut.g_req[gk].held_reg == held[gk]);
                    a_cap_ok_eq : assert (u_dut.g_req[gk].cap_ok_reg ==
                                          (held[gk] < cap_of(cfg_rob_cap[gk*8+:8])));
                    a_held_split : assert (held[gk] == in_rob[gk] + in_buf[gk]);
                    a_in_rob_bound : assert (in_rob[gk] <= rob_taken);
                    a_in_buf_bound : assert (in_buf[gk] <= {{CNT_W - 3{1'b0}}, 3'd4});
                end
            end
        end
    endgenerate

    always @* begin
        if (past_valid && !rst) begin
            a_rob_sum : assert (rob_sum == rob_taken);
            a_rob_bound : assert (rob_taken <= ROB_FULL);
            a_rdq_bound : assert (rdq_taken <= RDQ_FULL);
            a_rob_free_eq : assert (u_dut.rob_free_reg == ROB_FULL - rob_taken);
            a_rob_ok_eq : assert (u_dut.rob_rsv_ok_reg == (ROB_FULL - rob_taken > rob_rsv));
            a_rdq_free_eq : assert (u_dut.rdq_free_reg + u_dut.rel_dram_reg + u_dut.rel_fwd_reg ==
                                    RDQ_FULL - rdq_taken);
            a_rdq_ok_eq : assert (u_dut.rdq_rsv_ok_reg == (u_dut.rdq_free_reg > rdq_rsv));
        end
    end

    // Reachability: a requester at its cap, and the last ROB line taken by an urgent read.
    always @* begin
        if (past_valid && !rst) begin
            c_at_cap : cover (held[0] == cap_of(cfg_rob_cap[7:0]) && held[0] > ONE);
            c_urgent_reserve : cover (urgent_grant && rob_rsv != {CNT_W{1'b0}} &&
                                      ROB_FULL - rob_taken == ONE);
        end
    end

endmodule
