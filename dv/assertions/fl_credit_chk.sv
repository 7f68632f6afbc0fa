// fl_credit_chk: bound checker for fl_credit.
//
// Usage: take only with a credit available, give only with a credit outstanding.
// Behaviour: count stays within 0..MAX, avail equals (count != 0), and count
// follows a reference counter (MAX minus takes plus gives, same-cycle take and
// give cancel).
module fl_credit_chk #(
    parameter integer MAX = 4
) (
    input wire                         clk,
    input wire                         rst,
    input wire                         take,
    input wire                         give,
    input wire                         avail,
    input wire [$clog2(MAX + 1) - 1:0] count
);

    int model_count;

    always_ff @(posedge clk) begin
        if (rst) begin
            model_count <= MAX;
        end else begin
            model_count <= model_count - int'(take) + int'(give);
        end
    end

    a_take_legal :
    assert property (@(posedge clk) disable iff (rst) take |-> count != 0)
    else $error("fl_credit_chk: take with no credit");
    a_give_legal :
    assert property (@(posedge clk) disable iff (rst) give |-> int'(count) != MAX)
    else $error("fl_credit_chk: give with no credit outstanding");
    a_count_bound :
    assert property (@(posedge clk) disable iff (rst) int'(count) <= MAX)
    else $error("fl_credit_chk: count %0d above MAX", count);
    a_avail :
    assert property (@(posedge clk) disable iff (rst) avail == (count != 0))
    else $error("fl_credit_chk: avail does not match count");
    a_count_model :
    assert property (@(posedge clk) disable iff (rst) int'(count) == model_count)
    else $error("fl_credit_chk: count %0d, reference %0d", count, model_count);

endmodule
