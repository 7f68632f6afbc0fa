// fl_scrub: the internal maintenance requester at the arbiter (index NUM_PORTS): the
// background ECC scrubber and the training pattern read-back.
// Scrubber: when enabled, offers a read cfg_scrub_interval + 2 cycles after the last grant,
// one at a time, walking the lines 0 to cfg_map_limit - 1 and wrapping. A line with a corrected
// error is rewritten by a zero-strobe forced read-modify-write write piece: the write buffer
// fills the line from DRAM (the decoder corrects it) and writes it back, atomically with
// respect to every other access to that line. Lines with uncorrectable errors are left as they
// are (the DFI datapath logs them). While maint_hold is high (fl_power: a controller quiesce
// from its request to the end of its wake, or a frequency change) no scrub read starts and no
// write-back is offered; a request already offered stays valid until taken, a read in flight
// completes and its line is taken. A write-back owed under the hold waits (S_SCRUB_HELD, not
// busy, so the quiesce drain does not wait for it) and is offered when the hold falls; the
// timer reloads under the hold, so the next read comes cfg_scrub_interval + 1 cycles after it.
// Training: on train_req, writes a pattern line to line 0 of every rank, waits until the
// write buffer is empty (so the read-back comes from DRAM, not from the buffer), reads each
// line back and compares; train_pass[r] reports the result and train_done pulses.
// Training requests are not held (they belong to initialization, before init_ready).
// One read outstanding; throughput is not a goal. Handshakes: rd_req/wr_req valid/ready to the
// arbiter (valid held until taken), rsp_valid pushes from the ROB (always taken).
`include "fl_defs.vh"

module fl_scrub #(
    parameter integer LADDR_W       = 34,
    parameter integer MAP_W         = 28,
    parameter integer LINE_BYTES    = 64,
    parameter integer AXI_ID_W      = 8,
    parameter integer NUM_RANKS     = 2,
    parameter integer RANK_POS_BITS = 1
) (
    input  wire                       clk,
    input  wire                       rst,
    // configuration
    input  wire                       cfg_scrub_en,
    input  wire [15:0]                cfg_scrub_interval,
    input  wire [LADDR_W-1:0]         cfg_map_limit,
    input  wire [4:0]                 cfg_map_rank_pos,
    input  wire                       wb_idle,
    // maintenance hold from the power manager (registered there)
    input  wire                       maint_hold,
    // training handshake with the init sequencer
    input  wire                       train_req,
    output reg                        train_done,
    output reg  [NUM_RANKS-1:0]       train_pass,
    // read requests to the arbiter
    output wire                       rd_req_valid,
    input  wire                       rd_req_ready,
    output wire [LADDR_W-1:0]         rd_req_laddr,
    output wire [AXI_ID_W-1:0]        rd_req_id,
    output wire [3:0]                 rd_req_qos,
    output wire                       rd_req_urgent,
    output wire [`FL_META_W-1:0]      rd_req_meta,
    output wire                       rd_req_decerr,
    // write requests to the arbiter
    output wire                       wr_req_valid,
    input  wire                       wr_req_ready,
    output wire [LADDR_W-1:0]         wr_req_laddr,
    output wire [3:0]                 wr_req_qos,
    output wire [8*LINE_BYTES-1:0]    wr_req_data,
    output wire [LINE_BYTES-1:0]      wr_req_strb,
    output wire                       wr_req_rmw,
    // read lines from the ROB
    input  wire                       rsp_valid,
    output wire                       rsp_ready,
    input  wire [8*LINE_BYTES-1:0]    rsp_data,
    input  wire [7:0]                 rsp_uerr,
    input  wire                       rsp_cerr,
    // status
    output wire                       scrub_busy
);

    localparam integer LINE_W = 8 * LINE_BYTES;
    localparam integer RANK_W = 1;  // rank index width (one bit, 0 in a one-rank build)

    // States.
    localparam integer STATE_W = 4;
    localparam [STATE_W-1:0] S_IDLE = 4'd0;  // scrub timer running
    localparam [STATE_W-1:0] S_SCRUB_RD = 4'd1;  // scrub read offered (unless held)
    localparam [STATE_W-1:0] S_SCRUB_WAIT = 4'd2;  // scrub read in flight
    localparam [STATE_W-1:0] S_SCRUB_WR = 4'd3;  // corrected line: forced RMW write offered
    localparam [STATE_W-1:0] S_TRAIN_WR = 4'd4;  // training pattern write of rank train_rank
    localparam [STATE_W-1:0] S_TRAIN_DRAIN = 4'd5;  // waiting for the write buffer to empty
    localparam [STATE_W-1:0] S_TRAIN_RD = 4'd6;  // training read of rank train_rank offered
    localparam [STATE_W-1:0] S_TRAIN_WAIT = 4'd7;  // training read in flight
    localparam [STATE_W-1:0] S_SCRUB_HELD = 4'd8;  // write-back owed, waiting for the hold

    reg  [STATE_W-1:0]  state_reg;
    reg  [STATE_W-1:0]  state_next;
    reg                 offered_reg;  // a request was valid and not taken in the last cycle
    reg  [15:0]         timer_reg;
    reg  [LADDR_W-1:0]  scrub_addr_reg;
    reg  [RANK_W-1:0]   train_rank_reg;
    reg                 train_done_next;
    reg  [NUM_RANKS-1:0] train_pass_next;

    // Training pattern of a rank: byte i = i XOR 0xA5 XOR the rank number.
    function [LINE_W-1:0] pattern;
        input [RANK_W-1:0] rank;
        integer i;
        reg [7:0] b;
        begin
            pattern = {LINE_W{1'b0}};
            for (i = 0; i < LINE_BYTES; i = i + 1) begin
                b = i[7:0] ^ 8'hA5 ^ {7'd0, rank[0]};
                pattern[i*8 +: 8] = b;
            end
        end
    endfunction

    wire [LINE_W-1:0]  train_pattern = pattern(train_rank_reg);
    wire [LADDR_W-1:0] train_laddr;
    generate
        if (RANK_POS_BITS > 0) begin : g_rank_addr
            assign train_laddr = {{(LADDR_W - 1) {1'b0}}, train_rank_reg[0]} << cfg_map_rank_pos;
        end else begin : g_one_rank
            // One rank: the rank position register has no meaning.
            /* verilator lint_off UNUSEDSIGNAL */
            wire [4:0] unused_rank_pos = cfg_map_rank_pos;
            /* verilator lint_on UNUSEDSIGNAL */
            assign train_laddr = {LADDR_W{1'b0}};
        end
    endgenerate

    wire last_rank  = (train_rank_reg == NUM_RANKS[RANK_W-1:0] - 1'b1);
    wire rd_take    = rd_req_valid && rd_req_ready;
    wire wr_take    = wr_req_valid && wr_req_ready;
    wire timer_done = (timer_reg == 16'd0);
    wire line_ok    = (rsp_data == train_pattern) && (rsp_uerr == 8'd0);
    // A scrub request is shown only while not held, or once it has been shown (valid stays
    // high until taken); under the hold one not yet shown is withdrawn before it is shown.
    wire scrub_show = !maint_hold || offered_reg;

    // Next state.
    always @* begin
        state_next      = state_reg;
        train_done_next = 1'b0;
        train_pass_next = train_pass;
        case (state_reg)
            S_IDLE: begin
                if (train_req) begin
                    state_next = S_TRAIN_WR;
                end else if (cfg_scrub_en && timer_done && !maint_hold) begin
                    state_next = S_SCRUB_RD;
                end
            end
            S_SCRUB_RD: begin
                // Held before it was shown: no read; the same line comes again after the hold.
                if (rd_take) begin
                    state_next = S_SCRUB_WAIT;
                end else if (!scrub_show) begin
                    state_next = S_IDLE;
                end
            end
            S_SCRUB_WAIT: begin
                if (rsp_valid && rsp_cerr) begin
                    state_next = maint_hold ? S_SCRUB_HELD : S_SCRUB_WR;
                end else if (rsp_valid) begin
                    state_next = S_IDLE;
                end
            end
            S_SCRUB_WR: begin
                if (wr_take) begin
                    state_next = S_IDLE;
                end else if (!scrub_show) begin
                    state_next = S_SCRUB_HELD;
                end
            end
            S_SCRUB_HELD: begin
                if (!maint_hold) begin
                    state_next = S_SCRUB_WR;
                end
            end
            S_TRAIN_WR: begin
                if (wr_take) begin
                    state_next = last_rank ? S_TRAIN_DRAIN : S_TRAIN_WR;
                end
            end
            S_TRAIN_DRAIN: begin
                if (wb_idle) begin
                    state_next = S_TRAIN_RD;
                end
            end
            S_TRAIN_RD: begin
                if (rd_take) begin
                    state_next = S_TRAIN_WAIT;
                end
            end
            S_TRAIN_WAIT: begin
                if (rsp_valid) begin
                    train_pass_next[train_rank_reg] = line_ok;
                    if (last_rank) begin
                        state_next      = S_IDLE;
                        train_done_next = 1'b1;
                    end else begin
                        state_next = S_TRAIN_RD;
                    end
                end
            end
            default: state_next = S_IDLE;
        endcase
    end

    always @(posedge clk) begin
        if (rst) begin
            state_reg   <= S_IDLE;
            offered_reg <= 1'b0;
            train_done  <= 1'b0;
            train_pass  <= {NUM_RANKS{1'b0}};
        end else begin
            state_reg   <= state_next;
            offered_reg <= (rd_req_valid && !rd_req_ready) || (wr_req_valid && !wr_req_ready);
            train_done  <= train_done_next;
            train_pass  <= train_pass_next;
        end
    end

    // Training rank: 0 at the start, next rank after each write or read of the last rank.
    always @(posedge clk) begin
        if (rst) begin
            train_rank_reg <= {RANK_W{1'b0}};
        end else if (state_reg == S_IDLE && train_req) begin
            train_rank_reg <= {RANK_W{1'b0}};
        end else if ((state_reg == S_TRAIN_WR && wr_take) ||
                     (state_reg == S_TRAIN_WAIT && rsp_valid)) begin
            train_rank_reg <= last_rank ? {RANK_W{1'b0}} : train_rank_reg + 1'b1;
        end
    end

    // Scrub pacing: the timer reloads after each scrub read is taken and while held.
    always @(posedge clk) begin
        if (rst) begin
            timer_reg <= 16'd0;
        end else if ((rd_take && state_reg == S_SCRUB_RD) || maint_hold) begin
            timer_reg <= cfg_scrub_interval;
        end else if (!timer_done) begin
            timer_reg <= timer_reg - 16'd1;
        end
    end

    // Scrub address: next line after each completed scrub read, wrapping at the limit.
    wire [LADDR_W-1:0] scrub_addr_inc = scrub_addr_reg + 1'b1;
    always @(posedge clk) begin
        if (rst) begin
            scrub_addr_reg <= {LADDR_W{1'b0}};
        end else if ((state_reg == S_SCRUB_WAIT && rsp_valid && !rsp_cerr) ||
                     (state_reg == S_SCRUB_WR && wr_take)) begin
            scrub_addr_reg <= (scrub_addr_inc >= cfg_map_limit) ? {LADDR_W{1'b0}} : scrub_addr_inc;
        end
    end

    // Requests. Read meta: one piece covering the whole line (offset 0, one beat of the line
    // size, last); the maintenance requester takes the line as it is.
    wire [`FL_META_W-1:0] meta_line;
    assign meta_line[`FL_META_OFF +: `FL_OFF_W]     = {`FL_OFF_W{1'b0}};
    assign meta_line[`FL_META_SIZE +: 3]            = 3'd0;
    assign meta_line[`FL_META_NBEAT +: `FL_NBEAT_W] = {{(`FL_NBEAT_W - 1){1'b0}}, 1'b1};
    assign meta_line[`FL_META_LAST]                 = 1'b1;

    wire in_train = (state_reg == S_TRAIN_RD);
    assign rd_req_valid  = ((state_reg == S_SCRUB_RD) && scrub_show) || in_train;
    assign rd_req_laddr  = in_train ? train_laddr : scrub_addr_reg;
    assign rd_req_id     = {{(AXI_ID_W - 1){1'b0}}, in_train};
    assign rd_req_qos    = 4'd0;
    assign rd_req_urgent = 1'b0;
    assign rd_req_meta   = meta_line;
    assign rd_req_decerr = 1'b0;

    wire wr_train = (state_reg == S_TRAIN_WR);
    assign wr_req_valid = wr_train || ((state_reg == S_SCRUB_WR) && scrub_show);
    assign wr_req_laddr = wr_train ? train_laddr : scrub_addr_reg;
    assign wr_req_qos   = 4'd0;
    assign wr_req_data  = wr_train ? train_pattern : {LINE_W{1'b0}};
    assign wr_req_strb  = wr_train ? {LINE_BYTES{1'b1}} : {LINE_BYTES{1'b0}};
    assign wr_req_rmw   = !wr_train;

    // Every line is consumed in the cycle it arrives. A write-back held for the wake is no
    // work in the controller: nothing of it is queued, and it reads the line again when shown.
    assign rsp_ready  = 1'b1;
    assign scrub_busy = (state_reg != S_IDLE) && (state_reg != S_SCRUB_HELD);

    initial begin
        if (NUM_RANKS < 1 || NUM_RANKS > 2) begin
            $error("fl_scrub: NUM_RANKS must be 1 or 2 (%m)");
            $finish;
        end
        if (MAP_W > LADDR_W || AXI_ID_W < 1) begin
            $error("fl_scrub: MAP_W must not exceed LADDR_W (%m)");
            $finish;
        end
    end

endmodule
