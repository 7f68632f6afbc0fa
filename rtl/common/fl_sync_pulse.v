// fl_sync_pulse: single-cycle pulse crossing from src_clk to dst_clk (toggle based).
//
// Each src_pulse flips a source toggle flop; the level crosses through fl_sync_bit
// and an edge detector in the destination emits one dst_pulse per level change.
// Latency: SYNC_STAGES to SYNC_STAGES+1 dst_clk cycles from the src_clk edge that
// samples src_pulse.
// Spacing limit: there is no acknowledge, so each toggle level must be held long
// enough to be sampled: consecutive src_pulse must be more than one dst_clk period
// plus the synchronizer aperture apart; design for at least two dst_clk periods.
// The bound checker also requires at least four src_clk cycles between pulses.
// Closer pulses merge (two toggles can cancel) and are a usage error.
// Reset: src_rst and dst_rst are asserted together; one-sided reset can emit one
// spurious dst_pulse.
module fl_sync_pulse #(
    parameter integer SYNC_STAGES = 2
) (
    // Source clock domain
    input  wire src_clk,
    input  wire src_rst,
    input  wire src_pulse,
    // Destination clock domain
    input  wire dst_clk,
    input  wire dst_rst,
    output wire dst_pulse
);

    initial begin
        if (SYNC_STAGES < 2) begin
            $error("fl_sync_pulse: SYNC_STAGES must be at least 2");
            $finish;
        end
    end

    reg  src_toggle_reg;
    wire dst_toggle_sync;
    reg  dst_toggle_reg;

    // Source: one level change per pulse.
    always @(posedge src_clk) begin
        if (src_rst) begin
            src_toggle_reg <= 1'b0;
        end else if (src_pulse) begin
            src_toggle_reg <= ~src_toggle_reg;
        end
    end

    fl_sync_bit #(
        .WIDTH (1),
        .STAGES(SYNC_STAGES)
    ) u_toggle_sync (
        .clk(dst_clk),
        .rst(dst_rst),
        .d  (src_toggle_reg),
        .q  (dst_toggle_sync)
    );

    // Destination: edge detect on the synchronized level.
    always @(posedge dst_clk) begin
        if (dst_rst) begin
            dst_toggle_reg <= 1'b0;
        end else begin
            dst_toggle_reg <= dst_toggle_sync;
        end
    end

    assign dst_pulse = dst_toggle_sync ^ dst_toggle_reg;

endmodule
