// fl_ecc_dec: SECDED decoder (extended Hamming code) for one data word, the inverse of
// fl_ecc_enc (same position codes).
//
// syndrome[i], i < ECC_W-1: check[i] XOR the Hamming bit recomputed from data;
// syndrome[ECC_W-1]: XOR of every received data and check bit (overall parity).
// With h = syndrome[ECC_W-2:0] and s = syndrome[ECC_W-1]:
//   s = 0, h = 0            no error;
//   s = 1, h = 0            overall parity bit flipped: cerr, data unchanged;
//   s = 1, h = 2^i          check bit i flipped: cerr, data unchanged;
//   s = 1, h = pos(j)       data bit j flipped: corrected in data_out, cerr;
//   s = 1, h any other      more than two errors detected: uerr, data unchanged;
//   s = 0, h != 0           double error: uerr, data unchanged.
// Latency: combinational (the user registers). No handshake.
module fl_ecc_dec #(
    parameter integer DATA_W = 64,
    // Check bits: Hamming bits plus the overall parity bit (default derived from DATA_W).
    parameter integer ECC_W  = (DATA_W <= 1) ? 3 : (DATA_W <= 4) ? 4 : (DATA_W <= 11) ? 5 :
                               (DATA_W <= 26) ? 6 : (DATA_W <= 57) ? 7 : (DATA_W <= 120) ? 8 : 9
) (
    // Received code word
    input  wire [DATA_W-1:0] data,
    input  wire [ ECC_W-1:0] check,
    // Decoded word and status
    output wire [DATA_W-1:0] data_out,
    output wire              cerr,
    output wire              uerr,
    output wire [ ECC_W-1:0] syndrome
);

    localparam integer HAM_W = ECC_W - 1;

    // SECDED code constants, shared with the other half of the codec.
    `include "fl_ecc_h.vh"

    initial begin
        if (DATA_W < 1 || DATA_W > 247) begin
            $error("fl_ecc_dec: DATA_W must be 1..247 (%m)");
            $finish;
        end
        if (ECC_W != ham_width(DATA_W) + 1) begin
            $error("fl_ecc_dec: ECC_W must be %0d for DATA_W %0d (%m)", ham_width(DATA_W) + 1,
                   DATA_W);
            $finish;
        end
    end

    wire [ HAM_W-1:0] ham_syn;
    wire              par_syn;
    wire [DATA_W-1:0] flip;
    wire [ HAM_W-1:0] check_hit;
    wire              odd;
    wire              ham_zero;
    wire              check_err;
    wire              data_err;

    genvar gi;
    genvar gj;
    generate
        for (gi = 0; gi < HAM_W; gi = gi + 1) begin : g_ham
            localparam [DATA_W-1:0] MASK = ham_mask(gi);
            localparam [HAM_W-1:0] CHECK_POS = 1 << gi;
            assign ham_syn[gi]   = check[gi] ^ (^(data & MASK));
            // Syndrome pointing at check bit gi.
            assign check_hit[gi] = ham_syn == CHECK_POS;
        end
        // Syndrome pointing at data bit gj: flip it (only for an odd error count).
        for (gj = 0; gj < DATA_W; gj = gj + 1) begin : g_flip
            localparam [15:0] POS = data_pos(gj);
            localparam [HAM_W-1:0] DATA_POS = POS[HAM_W-1:0];
            assign flip[gj] = odd && (ham_syn == DATA_POS);
        end
    endgenerate

    assign par_syn   = (^data) ^ (^check);
    assign odd       = par_syn;
    assign ham_zero  = ham_syn == {HAM_W{1'b0}};
    assign check_err = odd && (ham_zero || (check_hit != {HAM_W{1'b0}}));
    assign data_err  = flip != {DATA_W{1'b0}};

    assign data_out  = data ^ flip;
    assign cerr      = check_err || data_err;
    assign uerr      = odd ? !(check_err || data_err) : !ham_zero;
    assign syndrome  = {par_syn, ham_syn};

endmodule
