// fl_credit_formal: formal harness for fl_credit (read with read_slang).
//
// Bounds (no assumption on take/give): count never exceeds MAX and avail equals
// (count != 0), also under usage errors (the counter saturates). With LEGAL
// defined, take and give are assumed legal (take only with count != 0, give
// only with count != MAX) and count must equal a reference counter. The same
// properties are concurrent SVA in dv/assertions/fl_credit_chk.sv.
module fl_credit_formal #(
    parameter integer MAX = 5
) (
    input wire clk,
    input wire rst,
    input wire take,
    input wire give
);

    localparam integer CNT_W = $clog2(MAX + 1);
    localparam integer MAX_I = MAX;
    localparam [CNT_W:0] MODEL_MAX = MAX_I[CNT_W:0];

    wire             avail;
    wire [CNT_W-1:0] count;

    fl_credit #(
        .MAX(MAX)
    ) u_dut (
        .clk  (clk),
        .rst  (rst),
        .take (take),
        .give (give),
        .avail(avail),
        .count(count)
    );

    reg           past_valid = 1'b0;
    reg [CNT_W:0] model_count;
    reg           seen_empty;

    always @(posedge clk) begin
        past_valid <= 1'b1;
    end

    always @(posedge clk) begin
        if (rst) begin
            seen_empty <= 1'b0;
        end else if (count == {CNT_W{1'b0}}) begin
            seen_empty <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            model_count <= MODEL_MAX;
        end else if (give && !take) begin
            model_count <= model_count + 1'b1;
        end else if (take && !give) begin
            model_count <= model_count - 1'b1;
        end
    end

    // Environment
    always @* begin
        if (!past_valid) begin
            m_reset : assume (rst);
        end
`ifdef LEGAL
        if (!rst) begin
            m_take_legal : assume (!take || (count != {CNT_W{1'b0}}));
            m_give_legal : assume (!give || (count != MAX_I[CNT_W-1:0]));
        end
`endif
    end

    // Properties (checked out of reset)
    always @* begin
        if (past_valid && !rst) begin
            a_count_bound : assert (count <= MAX_I[CNT_W-1:0]);
            a_avail : assert (avail == (count != {CNT_W{1'b0}}));
`ifdef LEGAL
            a_count_model : assert ({1'b0, count} == model_count);
`endif
        end
    end

    // Reachability: empty and full again after use.
    always @* begin
        if (past_valid && !rst) begin
            c_empty : cover (count == {CNT_W{1'b0}});
            c_refilled : cover (seen_empty && (count == MAX_I[CNT_W-1:0]));
        end
    end

endmodule
