// fl_arb_rr_formal: formal harness for fl_arb_rr (read with read_slang).
//
// Environment: reset in the first cycle; ack only with a grant. watch is an
// arbitrary requester index, held constant (read_slang does not honour the
// anyconst attribute, so it is a free input with a stability assumption).
// Properties, also in dv/assertions/fl_arb_rr_chk.sv as concurrent SVA:
// one-hot grant, grant only to a requester, grant whenever a request exists,
// gnt_valid/gnt_idx consistent, lock-in until ack, and no starvation: while
// requester watch keeps requesting it sees at most N-1 acks to others.
module fl_arb_rr_formal #(
    parameter integer N = 5
) (
    input wire                                    clk,
    input wire                                    rst,
    input wire [                           N-1:0] req,
    input wire                                    ack,
    input wire [((N > 1) ? $clog2(N) : 1) - 1:0] watch
);

    localparam integer IDX_W = (N > 1) ? $clog2(N) : 1;
    localparam integer CNT_W = $clog2(N + 1) + 1;
    localparam integer N_I = N;
    localparam integer WAIT_MAX_I = N - 1;
    localparam [IDX_W:0] N_VAL = N_I[IDX_W:0];
    localparam [CNT_W-1:0] WAIT_MAX = WAIT_MAX_I[CNT_W-1:0];

    wire [    N-1:0] gnt;
    wire             gnt_valid;
    wire [IDX_W-1:0] gnt_idx;

    fl_arb_rr #(
        .N(N)
    ) u_dut (
        .clk      (clk),
        .rst      (rst),
        .req      (req),
        .ack      (ack),
        .gnt      (gnt),
        .gnt_valid(gnt_valid),
        .gnt_idx  (gnt_idx)
    );

    reg             past_valid = 1'b0;
    reg             rst_d;
    reg             lock_check_d;
    reg [    N-1:0] gnt_d;
    reg [IDX_W-1:0] watch_d;
    reg [CNT_W-1:0] wait_acks;
    wire            watch_req;
    wire            watch_served;

    assign watch_req    = req[watch];
    assign watch_served = ack && gnt[watch];

    always @(posedge clk) begin
        past_valid   <= 1'b1;
        rst_d        <= rst;
        lock_check_d <= gnt_valid && !ack;
        gnt_d        <= gnt;
        watch_d      <= watch;
    end

    // Acks to others while watch keeps requesting without being served.
    always @(posedge clk) begin
        if (rst || !watch_req || watch_served) begin
            wait_acks <= {CNT_W{1'b0}};
        end else if (ack && (wait_acks != {CNT_W{1'b1}})) begin
            wait_acks <= wait_acks + 1'b1;
        end
    end

    // Environment
    always @* begin
        if (!past_valid) begin
            m_reset : assume (rst);
        end
        if (past_valid) begin
            m_watch_const : assume (watch == watch_d);
        end
        m_watch_range : assume ({1'b0, watch} < N_VAL);
        m_ack_with_gnt : assume (!ack || gnt_valid);
    end

    // Properties (checked out of reset)
    always @* begin
        if (past_valid && !rst) begin
            a_gnt_onehot : assert ((gnt & (gnt - 1'b1)) == {N{1'b0}});
            a_gnt_to_req : assert ((gnt & ~req) == {N{1'b0}});
            a_gnt_any : assert ((req == {N{1'b0}}) || (gnt != {N{1'b0}}));
            a_gnt_valid : assert (gnt_valid == (gnt != {N{1'b0}}));
            a_gnt_idx : assert (!gnt_valid || gnt[gnt_idx]);
            a_no_starve : assert (wait_acks <= WAIT_MAX);
        end
        if (past_valid && !rst && !rst_d) begin
            a_lock_in : assert (!lock_check_d || ((req & gnt_d) == {N{1'b0}}) || (gnt == gnt_d));
        end
    end

    // Reachability: the fairness bound is tight.
    always @* begin
        if (past_valid && !rst) begin
            c_wait_max : cover (wait_acks == WAIT_MAX);
        end
    end

endmodule
