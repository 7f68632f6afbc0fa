// ICGx1_ASAP7_75t_R: simulation model of the ASAP7 integrated clock gate cell.
//
// Pins as in the platform Liberty: CLK (clock), ENA (enable), SE (scan enable),
// GCLK (gated clock). A latch transparent while CLK is low holds ENA | SE;
// GCLK = CLK & latch. Same function as the platform's cell model, without its
// timing checks and primitives, so it runs in Verilator. Gate-level simulation
// uses the platform's standard-cell models instead of this file.
module ICGx1_ASAP7_75t_R (
    input  wire CLK,
    input  wire ENA,
    input  wire SE,
    output wire GCLK
);

    reg enable_latch;

    // Intended latch: transparent while CLK is low.
    /* verilator lint_off LATCH */
    always @* begin
        if (!CLK) begin
            enable_latch = ENA | SE;
        end
    end
    /* verilator lint_on LATCH */

    assign GCLK = CLK & enable_latch;

endmodule
