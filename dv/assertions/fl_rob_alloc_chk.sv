// fl_rob_alloc_chk: bound checker for fl_rob_alloc (free list of the read reorder
// buffer).
//
// Usage: rob_alloc only with an offer; rel_oh one-hot or zero, releasing only an
// allocated entry. A reference allocation vector (set by a take of the offered
// entry, cleared by rel_oh) checks that the offered entry is not allocated (no
// entry handed out twice), that the free vector is its complement (so the number
// of free entries is the depth minus the entries taken and not released), that
// an entry is offered exactly when one cycle earlier some entry was neither
// allocated nor being taken (none in the first cycle after reset), and that
// rob_empty is high exactly when no entry is allocated.
module fl_rob_alloc_chk #(
    parameter integer DEPTH = 64
) (
    input wire                     clk,
    input wire                     rst,
    input wire                     rob_alloc_valid,
    input wire [$clog2(DEPTH)-1:0] rob_alloc_idx,
    input wire                     rob_alloc,
    input wire [        DEPTH-1:0] rel_oh,
    input wire                     rob_empty,
    // free vector of the bound instance
    input wire [        DEPTH-1:0] free_reg
);

    logic [DEPTH-1:0] alloc_reg;
    logic             all_busy_d;
    logic [DEPTH-1:0] take_oh;

    assign take_oh = (rob_alloc && rob_alloc_valid) ? DEPTH'(1) << rob_alloc_idx : '0;

    always_ff @(posedge clk) begin
        if (rst) begin
            alloc_reg  <= '0;
            all_busy_d <= 1'b1;
        end else begin
            alloc_reg  <= (alloc_reg | take_oh) & ~rel_oh;
            all_busy_d <= (alloc_reg | take_oh) == '1;
        end
    end

    a_alloc_with_offer :
    assert property (@(posedge clk) disable iff (rst) rob_alloc |-> rob_alloc_valid)
    else $error("fl_rob_alloc_chk: rob_alloc without an offered entry");
    a_rel_onehot :
    assert property (@(posedge clk) disable iff (rst) $onehot0(rel_oh))
    else $error("fl_rob_alloc_chk: more than one entry released in a cycle");
    a_rel_allocated :
    assert property (@(posedge clk) disable iff (rst) (rel_oh & ~alloc_reg) == '0)
    else $error("fl_rob_alloc_chk: release of an entry that is not allocated");
    a_offer_free :
    assert property (@(posedge clk) disable iff (rst) rob_alloc_valid |-> !alloc_reg[rob_alloc_idx])
    else $error("fl_rob_alloc_chk: entry %0d offered while allocated", rob_alloc_idx);
    a_free_vector :
    assert property (@(posedge clk) disable iff (rst) free_reg == ~alloc_reg)
    else $error("fl_rob_alloc_chk: free vector does not match the allocations");
    a_offer_present :
    assert property (@(posedge clk) disable iff (rst) rob_alloc_valid == !all_busy_d)
    else $error("fl_rob_alloc_chk: offer does not match the free entries");
    a_empty :
    assert property (@(posedge clk) disable iff (rst) rob_empty == (alloc_reg == '0))
    else $error("fl_rob_alloc_chk: rob_empty does not match the allocations");

endmodule
