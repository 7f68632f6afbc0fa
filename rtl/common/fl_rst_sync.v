// fl_rst_sync: reset synchronizer, external active-low reset to a synchronous
// active-high reset in the clk domain.
//
// rst_in_n is inverted and passed through an fl_sync_bit chain (flops sync_reg
// in u_sync). rst asserts STAGES clk cycles after rst_in_n falls and deasserts
// STAGES clk cycles after rst_in_n rises, both with up to one cycle of sampling
// uncertainty. This is a plain synchronizer: assertion is synchronous too, so clk
// must run while rst_in_n is low, and rst_in_n must be held low for at least
// STAGES+1 clk cycles. Until the chain has filled after power-up, rst is unknown.
module fl_rst_sync #(
    parameter integer STAGES = 2
) (
    // Clock domain of the reset output
    input  wire clk,
    // External reset, active low, asynchronous to clk
    input  wire rst_in_n,
    // Synchronous active-high reset
    output wire rst
);

    initial begin
        if (STAGES < 2) begin
            $error("fl_rst_sync: STAGES must be at least 2");
            $finish;
        end
    end

    wire rst_in;

    assign rst_in = ~rst_in_n;

    // The chain itself has no reset: it is the source of the reset.
    fl_sync_bit #(
        .WIDTH (1),
        .STAGES(STAGES)
    ) u_sync (
        .clk(clk),
        .rst(1'b0),
        .d  (rst_in),
        .q  (rst)
    );

endmodule
