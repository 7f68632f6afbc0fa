// fl_lzc: trailing-zero count (index of the lowest set bit), combinational tree.
//
// cnt is the index of the lowest set bit of in and valid is |in; with no bit set
// valid is low and cnt reads all ones. Structure: a balanced binary tree of
// $clog2(N) levels; each node merges a low and a high half: valid = vl | vh,
// cnt = vl ? {0, cnt_lo} : {1, cnt_hi}. The input is zero-padded to a power of two.
// Typical use: pick the lowest free slot from a free vector.
module fl_lzc #(
    parameter integer N = 8
) (
    input  wire [                           N-1:0] in,
    output wire [((N > 1) ? $clog2(N) : 1) - 1:0] cnt,
    output wire                                    valid
);

    localparam integer CNT_W = (N > 1) ? $clog2(N) : 1;
    localparam integer PAD_N = 1 << CNT_W;

    initial begin
        if (N < 1) begin
            $error("fl_lzc: N must be at least 1");
            $finish;
        end
    end

    // Offset of level l's valid bits (level l has PAD_N / 2**l nodes, l = 1..CNT_W).
    function integer valid_offset;
        input integer level;
        begin
            valid_offset = PAD_N - PAD_N / (1 << (level - 1));
        end
    endfunction

    // Offset of level l's count fields (each node of level l has an l-bit count).
    function integer cnt_offset;
        input integer level;
        integer m;
        begin
            cnt_offset = 0;
            for (m = 1; m < level; m = m + 1) begin
                cnt_offset = cnt_offset + m * (PAD_N / (1 << m));
            end
        end
    endfunction

    localparam integer VALID_BITS = valid_offset(CNT_W + 1);
    localparam integer CNT_BITS = cnt_offset(CNT_W + 1);

    wire [     PAD_N-1:0] in_pad;
    wire [VALID_BITS-1:0] node_valid;
    wire [  CNT_BITS-1:0] node_cnt;

    generate
        if (PAD_N > N) begin : g_pad
            assign in_pad = {{(PAD_N - N) {1'b0}}, in};
        end else begin : g_nopad
            assign in_pad = in;
        end
    endgenerate

    genvar l;
    genvar k;
    generate
        for (l = 1; l <= CNT_W; l = l + 1) begin : g_level
            localparam integer VO = valid_offset(l);
            localparam integer CO = cnt_offset(l);
            localparam integer VO_CHILD = valid_offset((l > 1) ? l - 1 : 1);
            localparam integer CO_CHILD = cnt_offset((l > 1) ? l - 1 : 1);
            for (k = 0; k < PAD_N / (1 << l); k = k + 1) begin : g_node
                if (l == 1) begin : g_leaf
                    assign node_valid[VO+k] = in_pad[2*k] | in_pad[2*k+1];
                    assign node_cnt[CO+k]   = ~in_pad[2*k];
                end else begin : g_merge
                    wire             lo_valid;
                    wire             hi_valid;
                    wire [l-2:0] lo_cnt;
                    wire [l-2:0] hi_cnt;
                    assign lo_valid = node_valid[VO_CHILD+2*k];
                    assign hi_valid = node_valid[VO_CHILD+2*k+1];
                    assign lo_cnt = node_cnt[CO_CHILD+(2*k)*(l-1)+:(l-1)];
                    assign hi_cnt = node_cnt[CO_CHILD+(2*k+1)*(l-1)+:(l-1)];
                    assign node_valid[VO+k] = lo_valid | hi_valid;
                    assign node_cnt[CO+k*l+:l] = lo_valid ? {1'b0, lo_cnt} : {1'b1, hi_cnt};
                end
            end
        end
    endgenerate

    assign valid = node_valid[VALID_BITS-1];
    assign cnt   = node_cnt[CNT_BITS-1-:CNT_W];

endmodule
