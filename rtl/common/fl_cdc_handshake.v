// fl_cdc_handshake: multi-bit word crossing from src_clk to dst_clk with a two-phase
// (toggle) request/acknowledge handshake.
//
// Source: src_valid && src_ready captures src_data into a holding register and
// flips the request toggle; src_ready stays low until the acknowledge toggle has
// come back through fl_sync_bit. Destination: a request level change loads the
// holding register into dst_data_reg and raises dst_valid, which holds (with
// dst_data stable) until dst_ready; then the acknowledge toggle flips.
// Latency: word accepted to dst_valid is SYNC_STAGES+1 dst_clk cycles (+1 for
// sampling); dst_ready to src_ready is SYNC_STAGES src_clk cycles (+1).
// Throughput: one word per round trip; this is for control words, not streams.
// Hazard: src_data_reg is read in the dst domain without a synchronizer. It is
// written only while no request is outstanding and is held until the acknowledge
// returns, so it is stable for at least SYNC_STAGES dst_clk cycles before it is
// sampled. The SDC bounds src_data_reg -> dst_data_reg by a max delay below one
// dst_clk period (datapath only). Both resets are asserted together.
module fl_cdc_handshake #(
    parameter integer WIDTH       = 32,
    parameter integer SYNC_STAGES = 2
) (
    // Source clock domain
    input  wire             src_clk,
    input  wire             src_rst,
    input  wire             src_valid,
    output wire             src_ready,
    input  wire [WIDTH-1:0] src_data,
    // Destination clock domain
    input  wire             dst_clk,
    input  wire             dst_rst,
    output wire             dst_valid,
    input  wire             dst_ready,
    output wire [WIDTH-1:0] dst_data
);

    initial begin
        if (WIDTH < 1) begin
            $error("fl_cdc_handshake: WIDTH must be at least 1");
            $finish;
        end
        if (SYNC_STAGES < 2) begin
            $error("fl_cdc_handshake: SYNC_STAGES must be at least 2");
            $finish;
        end
    end

    // Source domain state
    reg              src_req_reg;
    reg  [WIDTH-1:0] src_data_reg;
    wire             src_ack_sync;
    wire             src_push;

    // Destination domain state
    wire             dst_req_sync;
    reg              dst_req_seen_reg;
    reg              dst_ack_reg;
    reg  [WIDTH-1:0] dst_data_reg;
    wire             dst_new_req;
    wire             dst_pop;

    // Source: busy from request until the acknowledge toggle matches it.
    assign src_ready = ~(src_req_reg ^ src_ack_sync);
    assign src_push  = src_valid & src_ready;

    always @(posedge src_clk) begin
        if (src_rst) begin
            src_req_reg <= 1'b0;
        end else if (src_push) begin
            src_req_reg <= ~src_req_reg;
        end
    end

    always @(posedge src_clk) begin
        if (src_push) begin
            src_data_reg <= src_data;
        end
    end

    fl_sync_bit #(
        .WIDTH (1),
        .STAGES(SYNC_STAGES)
    ) u_req_sync (
        .clk(dst_clk),
        .rst(dst_rst),
        .d  (src_req_reg),
        .q  (dst_req_sync)
    );

    // Destination: a request level change is a new word.
    assign dst_new_req = dst_req_sync ^ dst_req_seen_reg;
    assign dst_valid   = dst_req_seen_reg ^ dst_ack_reg;
    assign dst_pop     = dst_valid & dst_ready;

    always @(posedge dst_clk) begin
        if (dst_rst) begin
            dst_req_seen_reg <= 1'b0;
            dst_ack_reg      <= 1'b0;
        end else begin
            if (dst_new_req) begin
                dst_req_seen_reg <= dst_req_sync;
            end
            if (dst_pop) begin
                dst_ack_reg <= dst_req_seen_reg;
            end
        end
    end

    always @(posedge dst_clk) begin
        if (dst_new_req) begin
            dst_data_reg <= src_data_reg;
        end
    end

    assign dst_data = dst_data_reg;

    fl_sync_bit #(
        .WIDTH (1),
        .STAGES(SYNC_STAGES)
    ) u_ack_sync (
        .clk(src_clk),
        .rst(src_rst),
        .d  (dst_ack_reg),
        .q  (src_ack_sync)
    );

endmodule
