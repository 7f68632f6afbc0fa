// fl_clk_gate: integrated clock gate, ASAP7 version.
//
// Instantiates the library ICG cell ICGx1_ASAP7_75t_R (latch transparent while
// CLK is low on ENA | SE, GCLK = CLK & latch). Same ports and behaviour as the
// generic model in rtl/common/fl_clk_gate.v. en and test_en must settle before the
// rising edge of clk_in (setup to the ICG). The platform lists ICG* as do-not-use
// for the optimizer; an explicitly instantiated cell is kept and is the same cell
// the flow's own clock-gate mapping uses. Drive strength is fixed at x1; clock
// tree synthesis buffers clk_out.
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

    ICGx1_ASAP7_75t_R u_icg (
        .CLK (clk_in),
        .ENA (en),
        .SE  (test_en),
        .GCLK(clk_out)
    );

endmodule
