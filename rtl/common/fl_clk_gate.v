// fl_clk_gate: integrated clock gate, behavioural model (technology-independent).
//
// A latch transparent while clk_in is low captures en | test_en; clk_out is
// clk_in AND the latched enable, so clk_out is glitch-free as long as en and
// test_en settle before clk_in rises. Latency: an enable change sampled at one
// rising edge of clk_in affects the next high phase of clk_out (the same edge's
// high phase if it settles before that edge). test_en forces the clock on for
// scan. The technology version (rtl/tech/asap7/fl_clk_gate.v) instantiates the
// library cell; this model is for simulation and generic synthesis only.
module fl_clk_gate (
    // Clock input
    input  wire clk_in,
    // Functional enable, from logic clocked by clk_in
    input  wire en,
    // Test enable, forces the clock on
    input  wire test_en,
    // Gated clock
    output wire clk_out
);

    reg en_latch;

    // Intended latch: transparent while clk_in is low.
    /* verilator lint_off LATCH */
    always @* begin
        if (!clk_in) begin
            en_latch = en | test_en;
        end
    end
    /* verilator lint_on LATCH */

    assign clk_out = clk_in & en_latch;

endmodule
