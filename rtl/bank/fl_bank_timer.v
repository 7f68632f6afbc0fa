// fl_bank_timer: one timing counter of the DRAM timing checker.
//
// The count holds, at the end of core cycle t, the number of DRAM clocks from clock 4t to the
// earliest clock at which the command kind it guards may issue (0: no constraint left). Each
// cycle the count drops by four (one core cycle, saturating at 0) and is raised to the largest
// loaded candidate: a command at phase p of the current cycle that must be followed by the
// guarded kind no sooner than d clocks later loads the value p + d.
// code_next is the readiness of the guarded kind for an issue in cycle t+2, derived from the
// count before the update and from the candidates' own codes (the max commutes with the code),
// so that it does not wait for the counter's compare chain: 0..3 = legal from that phase of
// cycle t+2 on, 4 = not legal in cycle t+2.
// Latency: the count is registered; code_next is combinational and includes the current
// cycle's candidates, for the caller's output register.
module fl_bank_timer #(
    parameter integer CNT_W = 16,
    parameter integer NCAND = 1
) (
    input  wire                   clk,
    input  wire                   rst,
    // Candidates of the current cycle: load, value p + d, readiness code of the value
    input  wire [      NCAND-1:0] cand_load,
    input  wire [NCAND*CNT_W-1:0] cand_value,
    input  wire [    NCAND*3-1:0] cand_code,
    // Readiness for an issue two cycles later
    output wire [            2:0] code_next
);

    localparam integer CODE_W = 3;
    localparam [CODE_W-1:0] CODE_NOW = 3'd0;
    localparam [CODE_W-1:0] CODE_BLOCK = 3'd4;
    localparam [CNT_W-3:0] QUAD_ONE = {{(CNT_W - 3) {1'b0}}, 1'b1};

    initial begin
        if (CNT_W < 6) begin
            $error("fl_bank_timer: CNT_W must be at least 6 (%m)");
            $finish;
        end
        if (NCAND < 1) begin
            $error("fl_bank_timer: NCAND must be at least 1 (%m)");
            $finish;
        end
    end

    reg  [CNT_W-1:0] count_reg;
    reg  [CNT_W-1:0] count_next;
    reg  [CNT_W-1:0] count_dec;
    reg  [CODE_W-1:0] code_dec;
    reg  [CODE_W-1:0] code_max;
    wire [CNT_W-1:0] cand_value_k[0:NCAND-1];
    wire [CODE_W-1:0] cand_code_k[0:NCAND-1];

    genvar gk;
    generate
        for (gk = 0; gk < NCAND; gk = gk + 1) begin : g_cand
            assign cand_value_k[gk] = cand_value[gk*CNT_W+:CNT_W];
            assign cand_code_k[gk]  = cand_code[gk*CODE_W+:CODE_W];
        end
    endgenerate

    // One core cycle passes: four DRAM clocks, saturating at zero.
    always @* begin
        if (count_reg[CNT_W-1:2] != {(CNT_W - 2) {1'b0}}) begin
            count_dec = {count_reg[CNT_W-1:2] - QUAD_ONE, count_reg[1:0]};
        end else begin
            count_dec = {CNT_W{1'b0}};
        end
    end

    // Readiness of the decremented count for cycle t+2: it is count - 4 - 8 clocks past the
    // start of that cycle, so 16 or more blocks, 12..15 gives phase count - 12.
    always @* begin
        if (count_reg[CNT_W-1:4] != {(CNT_W - 4) {1'b0}}) begin
            code_dec = CODE_BLOCK;
        end else if (count_reg[3:2] == 2'b11) begin
            code_dec = {1'b0, count_reg[1:0]};
        end else begin
            code_dec = CODE_NOW;
        end
    end

    // Raise to the largest loaded candidate.
    integer k;
    always @* begin
        count_next = count_dec;
        code_max   = code_dec;
        for (k = 0; k < NCAND; k = k + 1) begin
            if (cand_load[k] && (cand_value_k[k] > count_next)) begin
                count_next = cand_value_k[k];
            end
            if (cand_load[k] && (cand_code_k[k] > code_max)) begin
                code_max = cand_code_k[k];
            end
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            count_reg <= {CNT_W{1'b0}};
        end else begin
            count_reg <= count_next;
        end
    end

    assign code_next = code_max;

endmodule
