// fl_init: DRAM initialization sequencer, training request, DFI init, controller-update and
// PHY-update handshakes.
// Sequence: dfi_init_start is high from reset until dfi_init_complete is seen. A cfg_init_start
// pulse (held if it comes before dfi_init_complete) runs entries 0 .. cfg_init_len-1 of
// cfg_init_seq in order, until END. DRAM reset and CKE stay low until RESET_HIGH and CKE_HIGH
// raise them. MRS and ZQCL go to rank 0, then rank 1, through init_cmd (valid/ready: payload
// stable while valid, ready high in the cycle the scheduler puts the command on the bus).
// Waits in core cycles of ceil(nCK / 4): value after RESET_HIGH and WAIT, max(value, tXPR)
// after CKE_HIGH, tMRD after an MRS followed by an MRS, tMOD after the last, tZQCL after each
// ZQCL. END, an unknown op or the end of the list raise init_done; with cfg_train_en, train_req
// then stays high until train_done (combinationally masked by train_done, so the requester does
// not start again). A start after the sequence began is ignored; only reset re-runs it.
// Updates: after init_done, dfi_ctrlupd_req once cfg_ctrlupd_interval cycles have passed since
// the previous one and the scheduler and datapath are idle; dfi_phyupd_req at any time. Both
// raise upd_block (no new commands), wait for sched_idle && dp_idle under upd_block, then
// handshake; upd_block falls after ack falls (controller) or after req falls (PHY).
// Latency: an entry is fetched and decoded in 2 cycles; a pin change shows 1 cycle after the
// decode, a command is offered 1 cycle after it; a wait of W cycles ends W+1 cycles after the
// pin change or ready. Every output is a register except train_req (train_req_reg & !train_done).
`include "fl_defs.vh"

module fl_init #(
    parameter integer NUM_RANKS = 2,
    parameter integer BANK_W    = 5
) (
    input  wire                        clk,
    input  wire                        rst,
    // ---------------------------------------------------------------- configuration (fl_regs)
    // Only tMRD, tMOD, tZQCL and tXPR of the timing set are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        `FL_TM_W-1:0] cfg_timing,            // active timing set, nCK
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               511:0] cfg_init_seq,          // entry k at [32k +: 32]
    input  wire [                 3:0] cfg_init_len,          // entries run
    input  wire                        cfg_init_start,        // pulse
    input  wire                        cfg_train_en,
    input  wire [                15:0] cfg_ctrlupd_interval,  // cycles, 0 = off
    // ---------------------------------------------------------------- commands (fl_sched)
    output wire                        init_cmd_valid,
    output wire [  `FL_ROW_TYPE_W-1:0] init_cmd_type,         // MRS or ZQCL
    output wire [          BANK_W-1:0] init_cmd_bank,         // {rank, MR number}
    output wire [  `FL_DFI_ADDR_W-1:0] init_cmd_addr,         // MR value
    input  wire                        init_cmd_ready,
    // ---------------------------------------------------------------- DRAM pins (fl_dfi), status
    output wire                        init_done,
    output wire                        init_reset_n,
    output wire [       NUM_RANKS-1:0] init_cke,
    // ---------------------------------------------------------------- training (fl_scrub)
    output wire                        train_req,
    input  wire                        train_done,
    // ---------------------------------------------------------------- update blocking
    input  wire                        sched_idle,
    input  wire                        dp_idle,
    output wire                        upd_block,
    // ---------------------------------------------------------------- DFI init and updates
    output wire                        dfi_init_start,
    input  wire                        dfi_init_complete,
    output wire                        dfi_ctrlupd_req,
    input  wire                        dfi_ctrlupd_ack,
    input  wire                        dfi_phyupd_req,
    // Every PHY update type is answered the same way.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                 1:0] dfi_phyupd_type,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        dfi_phyupd_ack
);

    // Entry format: [31:28] op, [27:24] argument, [23:0] value.
    localparam integer ENTRY_W = 32;
    localparam integer IDX_W = 4;
    localparam integer OP_W = 4;
    localparam integer ARG_W = 4;
    localparam integer VAL_W = 24;
    localparam integer E_OP = 28;
    localparam integer E_ARG = 24;
    localparam integer E_VAL = 0;
    localparam [4:0] E_OP_B = 5'd28;  // op LSB inside an entry, as a 5-bit offset
    localparam integer WAIT_W = 24;
    localparam integer FW = `FL_TM_FW;
    localparam integer AW = `FL_DFI_ADDR_W;
    localparam integer TYPE_W = `FL_ROW_TYPE_W;
    localparam integer RANK_W = 1;
    localparam integer MR_W = BANK_W - RANK_W;  // {bg, ba} bits of the bank index
    localparam integer MR_NUM_W = 3;
    localparam integer LAST_RANK = NUM_RANKS - 1;

    // Ops.
    localparam [OP_W-1:0] OP_END = 4'h0;
    localparam [OP_W-1:0] OP_RESET_HIGH = 4'h1;
    localparam [OP_W-1:0] OP_CKE_HIGH = 4'h2;
    localparam [OP_W-1:0] OP_MRS = 4'h5;
    localparam [OP_W-1:0] OP_ZQCL = 4'h7;
    localparam [OP_W-1:0] OP_WAIT = 4'hE;

    // Sequencer states.
    localparam [2:0] S_PHY = 3'd0;  // before the start: PHY init, cfg_init_start
    localparam [2:0] S_FETCH = 3'd1;  // entry idx_reg read into entry_reg
    localparam [2:0] S_EXEC = 3'd2;  // entry decoded: pin change, wait or command
    localparam [2:0] S_CMD = 3'd3;  // command of rank rank_reg offered, waiting for ready
    localparam [2:0] S_WAIT = 3'd4;  // wait_reg counting down
    localparam [2:0] S_TRAIN = 3'd5;  // init_done, train_req until train_done
    localparam [2:0] S_DONE = 3'd6;  // init_done

    // Update states.
    localparam [2:0] U_IDLE = 3'd0;
    localparam [2:0] U_CDRAIN = 3'd1;  // controller update: upd_block, waiting for idle
    localparam [2:0] U_CREQ = 3'd2;  // dfi_ctrlupd_req high, waiting for ack
    localparam [2:0] U_CEND = 3'd3;  // req low, waiting for ack low
    localparam [2:0] U_PDRAIN = 3'd4;  // PHY update: upd_block, waiting for idle
    localparam [2:0] U_PACK = 3'd5;  // dfi_phyupd_ack high until req falls

    // Controller update: a PHY that does not answer (ack rise, or ack fall after req fell)
    // within 2**UPD_TMR_W cycles ends the handshake, so upd_block cannot stay high.
    localparam integer UPD_TMR_W = 6;

    initial begin
        if ((NUM_RANKS < 1) || (NUM_RANKS > 2)) begin
            $error("fl_init: NUM_RANKS must be 1 or 2 (%m)");
            $finish;
        end
        if ((BANK_W < 4) || (BANK_W > 5)) begin
            $error("fl_init: BANK_W must be 4 or 5 ({rank, bg, ba}) (%m)");
            $finish;
        end
    end

    // Core cycles covering n DRAM clocks: ceil(n / 4).
    function [WAIT_W-1:0] f_cycles;
        input [WAIT_W-1:0] n;
        begin
            f_cycles = {2'b00, n[WAIT_W-1:2]} + {{(WAIT_W - 1) {1'b0}}, |n[1:0]};
        end
    endfunction

    function [WAIT_W-1:0] f_ext;
        input [FW-1:0] t;
        begin
            f_ext = {{(WAIT_W - FW) {1'b0}}, t};
        end
    endfunction

    wire [WAIT_W-1:0] t_xpr  = f_ext(cfg_timing[`FL_TM(`FL_T_XPR)]);
    wire [WAIT_W-1:0] t_mrd  = f_ext(cfg_timing[`FL_TM(`FL_T_MRD)]);
    wire [WAIT_W-1:0] t_mod  = f_ext(cfg_timing[`FL_TM(`FL_T_MOD)]);
    wire [WAIT_W-1:0] t_zqcl = f_ext(cfg_timing[`FL_TM(`FL_T_ZQCL)]);

    // ------------------------------------------------------------------ registers
    reg  [         2:0] seq_state_reg;
    reg  [         2:0] seq_state_next;
    reg  [   IDX_W-1:0] idx_reg;
    reg  [   IDX_W-1:0] idx_next;
    reg  [  RANK_W-1:0] rank_reg;
    reg  [  RANK_W-1:0] rank_next;
    reg  [  WAIT_W-1:0] wait_reg;
    reg  [  WAIT_W-1:0] wait_next;
    reg                 start_pend_reg;
    reg                 start_pend_next;
    reg                 reset_n_reg;
    reg                 reset_n_next;
    reg  [NUM_RANKS-1:0] cke_reg;
    reg  [NUM_RANKS-1:0] cke_next;
    reg                 done_reg;
    reg                 done_next;
    reg                 train_req_reg;
    reg                 train_req_next;
    reg                 cmd_valid_reg;
    reg                 init_start_reg;
    reg                 init_start_next;
    // Datapath (loaded with an enable, meaningless otherwise).
    reg  [ ENTRY_W-1:0] entry_reg;
    reg                 next_mrs_reg;
    reg  [  TYPE_W-1:0] cmd_type_reg;
    reg  [    MR_W-1:0] cmd_mr_reg;
    reg  [      AW-1:0] cmd_addr_reg;
    // Updates.
    reg  [         2:0] upd_state_reg;
    reg  [         2:0] upd_state_next;
    reg  [UPD_TMR_W-1:0] upd_tmr_reg;
    reg  [UPD_TMR_W-1:0] upd_tmr_next;
    reg  [        15:0] upd_cnt_reg;
    reg  [        15:0] upd_cnt_next;
    reg                 upd_block_reg;
    reg                 ctrlupd_req_reg;
    reg                 phyupd_ack_reg;

    // ------------------------------------------------------------------ entry fetch
    // idx_reg < cfg_init_len (at most 15), so entry 15 is never run.
    wire [  IDX_W-1:0] idx_inc   = idx_reg + 1'b1;
    wire [ENTRY_W-1:0] entry_sel = cfg_init_seq[{idx_reg, 5'd0}+:ENTRY_W];
    wire [   OP_W-1:0] op_ahead  = cfg_init_seq[{idx_inc, E_OP_B}+:OP_W];
    wire               entry_run = idx_reg < cfg_init_len;
    // The next entry is an MRS: the MRS ahead of it waits tMRD, not tMOD.
    wire               mrs_ahead = (idx_inc < cfg_init_len) && (op_ahead == OP_MRS);

    wire [   OP_W-1:0] op    = entry_reg[E_OP+:OP_W];
    wire [  ARG_W-1:0] arg   = entry_reg[E_ARG+:ARG_W];  // MR number or rank mask
    wire [  VAL_W-1:0] value = entry_reg[E_VAL+:VAL_W];

    // MR number {BG0, BA1, BA0}: MR0 .. MR7 on the bank bits of the bank index (BG1, if the
    // device has it, is 0). An MRS entry with argument bit 3 set names no mode register.
    wire [MR_W-1:0] mr_bank = {{(MR_W - MR_NUM_W) {1'b0}}, arg[MR_NUM_W-1:0]};

    // ------------------------------------------------------------------ decode
    // A PHY update holds the sequence before its next step (pins and commands alike).
    wire exec_go   = (seq_state_reg == S_EXEC) && !upd_block_reg;
    wire op_pin    = (op == OP_RESET_HIGH) || (op == OP_CKE_HIGH) || (op == OP_WAIT);
    wire op_mrs    = (op == OP_MRS) && !arg[MR_NUM_W];
    wire op_cmd    = op_mrs || (op == OP_ZQCL);
    // END, an unknown op or an MRS to MR8 .. MR15 (no error input exists in the register file).
    wire op_end    = (op == OP_END) || (!op_pin && !op_cmd);
    wire last_rank = (rank_reg == LAST_RANK[RANK_W-1:0]);
    wire cmd_take  = (seq_state_reg == S_CMD) && init_cmd_ready;
    wire wait_zero = (wait_reg == {WAIT_W{1'b0}});
    wire phy_ready = !init_start_reg;
    // An ending entry or the end of the list.
    wire finish    = ((seq_state_reg == S_FETCH) && !entry_run) ||
        (exec_go && op_end);

    wire [WAIT_W-1:0] cke_wait  = (value < t_xpr) ? t_xpr : value;
    wire [WAIT_W-1:0] exec_wait = f_cycles((op == OP_CKE_HIGH) ? cke_wait : value);
    wire [WAIT_W-1:0] mrs_wait  = (last_rank && !next_mrs_reg) ? t_mod : t_mrd;
    wire [WAIT_W-1:0] cmd_wait  = f_cycles((cmd_type_reg == `FL_ROW_MRS) ? mrs_wait : t_zqcl);

    // ------------------------------------------------------------------ sequencer state
    always @* begin
        seq_state_next = seq_state_reg;
        case (seq_state_reg)
            S_PHY: begin
                if (start_pend_reg && phy_ready) begin
                    seq_state_next = S_FETCH;
                end
            end
            S_FETCH: begin
                if (entry_run) begin
                    seq_state_next = S_EXEC;
                end
            end
            S_EXEC: begin
                if (exec_go && op_pin) begin
                    seq_state_next = S_WAIT;
                end else if (exec_go && op_cmd) begin
                    seq_state_next = S_CMD;
                end
            end
            S_CMD: begin
                if (init_cmd_ready) begin
                    seq_state_next = S_WAIT;
                end
            end
            S_WAIT: begin
                // rank_reg is back at 0 after the last rank of a command.
                if (wait_zero) begin
                    seq_state_next = (rank_reg != {RANK_W{1'b0}}) ? S_CMD : S_FETCH;
                end
            end
            S_TRAIN: begin
                if (train_done) begin
                    seq_state_next = S_DONE;
                end
            end
            S_DONE: ;
            default: seq_state_next = S_PHY;
        endcase
        if (finish) begin
            seq_state_next = cfg_train_en ? S_TRAIN : S_DONE;
        end
    end

    // Entry index and rank: next entry when a wait ends with every rank served.
    always @* begin
        idx_next  = idx_reg;
        rank_next = rank_reg;
        if ((seq_state_reg == S_WAIT) && wait_zero && (rank_reg == {RANK_W{1'b0}})) begin
            idx_next = idx_inc;
        end
        if (cmd_take) begin
            rank_next = last_rank ? {RANK_W{1'b0}} : rank_reg + 1'b1;
        end
    end

    // Wait counter: loaded at the pin change or at the command's ready.
    always @* begin
        wait_next = wait_reg;
        if (exec_go) begin
            wait_next = exec_wait;
        end else if (cmd_take) begin
            wait_next = cmd_wait;
        end else if ((seq_state_reg == S_WAIT) && !wait_zero) begin
            wait_next = wait_reg - 1'b1;
        end
    end

    // Start request, PHY init handshake, pins, init_done and the training request.
    always @* begin
        start_pend_next = start_pend_reg;
        if (seq_state_reg != S_PHY) begin
            start_pend_next = 1'b0;
        end else if (cfg_init_start) begin
            start_pend_next = 1'b1;
        end
        init_start_next = init_start_reg && !dfi_init_complete;
        reset_n_next    = reset_n_reg || (exec_go && (op == OP_RESET_HIGH));
        cke_next        = cke_reg;
        if (exec_go && (op == OP_CKE_HIGH)) begin
            cke_next = cke_reg | arg[NUM_RANKS-1:0];
        end
        done_next      = done_reg || finish;
        train_req_next = (train_req_reg && !train_done) || (finish && cfg_train_en);
    end

    always @(posedge clk) begin
        if (rst) begin
            seq_state_reg  <= S_PHY;
            idx_reg        <= {IDX_W{1'b0}};
            rank_reg       <= {RANK_W{1'b0}};
            wait_reg       <= {WAIT_W{1'b0}};
            start_pend_reg <= 1'b0;
            init_start_reg <= 1'b1;
            reset_n_reg    <= 1'b0;
            cke_reg        <= {NUM_RANKS{1'b0}};
            done_reg       <= 1'b0;
            train_req_reg  <= 1'b0;
            cmd_valid_reg  <= 1'b0;
        end else begin
            seq_state_reg  <= seq_state_next;
            idx_reg        <= idx_next;
            rank_reg       <= rank_next;
            wait_reg       <= wait_next;
            start_pend_reg <= start_pend_next;
            init_start_reg <= init_start_next;
            reset_n_reg    <= reset_n_next;
            cke_reg        <= cke_next;
            done_reg       <= done_next;
            train_req_reg  <= train_req_next;
            cmd_valid_reg  <= seq_state_next == S_CMD;
        end
    end

    // Entry and command payload.
    always @(posedge clk) begin
        if (seq_state_reg == S_FETCH) begin
            entry_reg    <= entry_sel;
            next_mrs_reg <= mrs_ahead;
        end
        if (exec_go && op_cmd) begin
            cmd_type_reg <= op_mrs ? `FL_ROW_MRS : `FL_ROW_ZQCL;
            cmd_mr_reg   <= op_mrs ? mr_bank : {MR_W{1'b0}};
            cmd_addr_reg <= op_mrs ? value[AW-1:0] : {AW{1'b0}};
        end
    end

    // ------------------------------------------------------------------ updates
    wire idle_now  = sched_idle && dp_idle;
    wire upd_to    = &upd_tmr_reg;
    wire ctrl_due  = done_reg && (cfg_ctrlupd_interval != 16'd0) &&
        (upd_cnt_reg >= cfg_ctrlupd_interval);

    always @* begin
        upd_state_next = upd_state_reg;
        case (upd_state_reg)
            U_IDLE: begin
                if (dfi_phyupd_req) begin
                    upd_state_next = U_PDRAIN;
                end else if (ctrl_due && idle_now) begin
                    upd_state_next = U_CDRAIN;
                end
            end
            U_CDRAIN: begin
                // A PHY request takes the slot; the controller update stays due.
                if (dfi_phyupd_req) begin
                    upd_state_next = U_PDRAIN;
                end else if (idle_now) begin
                    upd_state_next = U_CREQ;
                end
            end
            U_CREQ: begin
                if (dfi_ctrlupd_ack || upd_to) begin
                    upd_state_next = U_CEND;
                end
            end
            U_CEND: begin
                if (!dfi_ctrlupd_ack || upd_to) begin
                    upd_state_next = U_IDLE;
                end
            end
            U_PDRAIN: begin
                // A request withdrawn before the ack ends the update.
                if (!dfi_phyupd_req) begin
                    upd_state_next = U_IDLE;
                end else if (idle_now) begin
                    upd_state_next = U_PACK;
                end
            end
            U_PACK: begin
                if (!dfi_phyupd_req) begin
                    upd_state_next = U_IDLE;
                end
            end
            default: upd_state_next = U_IDLE;
        endcase
    end

    // Handshake timer (per controller-update state) and the interval counter, which restarts
    // when a controller update ends and holds once the interval has passed.
    wire ctrl_run = (upd_state_reg == U_CREQ) || (upd_state_reg == U_CEND);

    always @* begin
        upd_tmr_next = {UPD_TMR_W{1'b0}};
        if (ctrl_run && (upd_state_next == upd_state_reg)) begin
            upd_tmr_next = upd_tmr_reg + 1'b1;
        end
        upd_cnt_next = upd_cnt_reg;
        if (!done_reg || ctrl_run) begin
            upd_cnt_next = 16'd0;
        end else if (upd_cnt_reg < cfg_ctrlupd_interval) begin
            upd_cnt_next = upd_cnt_reg + 16'd1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            upd_state_reg   <= U_IDLE;
            upd_tmr_reg     <= {UPD_TMR_W{1'b0}};
            upd_cnt_reg     <= 16'd0;
            upd_block_reg   <= 1'b0;
            ctrlupd_req_reg <= 1'b0;
            phyupd_ack_reg  <= 1'b0;
        end else begin
            upd_state_reg   <= upd_state_next;
            upd_tmr_reg     <= upd_tmr_next;
            upd_cnt_reg     <= upd_cnt_next;
            upd_block_reg   <= upd_state_next != U_IDLE;
            ctrlupd_req_reg <= upd_state_next == U_CREQ;
            phyupd_ack_reg  <= upd_state_next == U_PACK;
        end
    end

    // ------------------------------------------------------------------ outputs
    assign init_cmd_valid  = cmd_valid_reg;
    assign init_cmd_type   = cmd_type_reg;
    assign init_cmd_bank   = {rank_reg, cmd_mr_reg};
    assign init_cmd_addr   = cmd_addr_reg;
    assign init_done       = done_reg;
    assign init_reset_n    = reset_n_reg;
    assign init_cke        = cke_reg;
    assign train_req       = train_req_reg && !train_done;
    assign upd_block       = upd_block_reg;
    assign dfi_init_start  = init_start_reg;
    assign dfi_ctrlupd_req = ctrlupd_req_reg;
    assign dfi_phyupd_ack  = phyupd_ack_reg;

endmodule
