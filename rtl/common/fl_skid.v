// fl_skid: two-entry register slice (skid buffer) that breaks valid and ready
// timing paths at full throughput.
//
// s_ready and m_valid are registers; there is no combinational path between the
// two sides. A word pushed in cycle t is at m_valid in cycle t+1. When m_ready is
// low while the output register is full, one more word is accepted into the skid
// register and s_ready drops in the next cycle. m_data is stable while m_valid is
// high and m_ready low.
// Reset: valid flags; data registers are not reset.
module fl_skid #(
    parameter integer WIDTH = 32
) (
    input  wire             clk,
    input  wire             rst,
    // Source interface
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    // Destination interface
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

    initial begin
        if (WIDTH < 1) begin
            $error("fl_skid: WIDTH must be at least 1");
            $finish;
        end
    end

    reg  [WIDTH-1:0] out_data_reg;
    reg              out_valid_reg;
    reg              out_valid_next;
    reg  [WIDTH-1:0] skid_data_reg;
    reg              skid_valid_reg;
    reg              skid_valid_next;
    reg              out_load_input;
    reg              out_load_skid;
    reg              skid_load;
    wire             push;
    wire             pop;

    assign s_ready = ~skid_valid_reg;
    assign m_valid = out_valid_reg;
    assign m_data  = out_data_reg;
    assign push    = s_valid & ~skid_valid_reg;
    assign pop     = out_valid_reg & m_ready;

    // Steering: the skid entry drains first; input goes to the output register
    // when it is empty or being popped, else to the skid register.
    always @* begin
        out_load_input = 1'b0;
        out_load_skid  = 1'b0;
        skid_load      = 1'b0;
        if (skid_valid_reg) begin
            out_load_skid = pop;
        end else if (push) begin
            out_load_input = ~out_valid_reg | pop;
            skid_load      = out_valid_reg & ~pop;
        end
    end

    always @* begin
        out_valid_next  = out_valid_reg;
        skid_valid_next = skid_valid_reg;
        if (out_load_input | out_load_skid) begin
            out_valid_next = 1'b1;
        end else if (pop) begin
            out_valid_next = 1'b0;
        end
        if (skid_load) begin
            skid_valid_next = 1'b1;
        end else if (out_load_skid) begin
            skid_valid_next = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (rst) begin
            out_valid_reg  <= 1'b0;
            skid_valid_reg <= 1'b0;
        end else begin
            out_valid_reg  <= out_valid_next;
            skid_valid_reg <= skid_valid_next;
        end
    end

    always @(posedge clk) begin
        if (out_load_input) begin
            out_data_reg <= s_data;
        end else if (out_load_skid) begin
            out_data_reg <= skid_data_reg;
        end
    end

    always @(posedge clk) begin
        if (skid_load) begin
            skid_data_reg <= s_data;
        end
    end

endmodule
