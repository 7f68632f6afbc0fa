// Sequential equivalence miter of mutant m13 (dv/mutants/mutants.tsv), doorbell-cam widths:
// the unmutated write-line stage (read as fl_wr_line_gold) and the mutated one get the same
// inputs from a common reset; every handshake output is equal in every cycle and every
// payload is equal while its valid is high. Proved unbounded by dv/mutants/eqv/m13.sby.
module fl_mut_m13_miter (
    input wire        clk,
    input wire        rst,
    input wire [26:0] cfg_map_limit,
    input wire        aw_valid,
    input wire        aw_allow,
    input wire [ 3:0] aw_id,
    input wire [31:0] aw_addr,
    input wire [ 7:0] aw_len,
    input wire [ 2:0] aw_size,
    input wire [ 1:0] aw_burst,
    input wire [ 3:0] aw_qos,
    input wire        w_valid,
    input wire [63:0] w_data,
    input wire [ 7:0] w_strb,
    input wire        wr_req_ready,
    input wire        b_ready
);

`define FL_M13_PORTS(p) \
    .clk(clk), .rst(rst), .cfg_map_limit(cfg_map_limit), .aw_valid(aw_valid), \
    .aw_ready(p``_aw_ready), .aw_allow(aw_allow), .aw_id(aw_id), .aw_addr(aw_addr), \
    .aw_len(aw_len), .aw_size(aw_size), .aw_burst(aw_burst), .aw_qos(aw_qos), \
    .w_valid(w_valid), .w_ready(p``_w_ready), .w_data(w_data), .w_strb(w_strb), \
    .wr_req_valid(p``_v), .wr_req_ready(wr_req_ready), .wr_req_laddr(p``_laddr), \
    .wr_req_qos(p``_qos), .wr_req_data(p``_data), .wr_req_strb(p``_strb), \
    .b_valid(p``_bv), .b_ready(b_ready), .b_id(p``_bid), .b_resp(p``_bresp), .busy(p``_busy)

    wire         g_aw_ready, g_w_ready, g_v, g_bv, g_busy;
    wire         m_aw_ready, m_w_ready, m_v, m_bv, m_busy;
    wire [ 26:0] g_laddr, m_laddr;
    wire [  3:0] g_qos, m_qos, g_bid, m_bid;
    wire [255:0] g_data, m_data;
    wire [ 31:0] g_strb, m_strb;
    wire [  1:0] g_bresp, m_bresp;

    fl_wr_line_gold #(
        .AXI_DATA_W(64), .AXI_ID_W(4), .AXI_ADDR_W(32), .LINE_BYTES(32)
    ) u_gold (`FL_M13_PORTS(g));

    fl_axi_port_wr_line #(
        .AXI_DATA_W(64), .AXI_ID_W(4), .AXI_ADDR_W(32), .LINE_BYTES(32)
    ) u_mutant (`FL_M13_PORTS(m));

    reg first = 1'b1;
    always @(posedge clk) first <= 1'b0;

    always @* begin
        if (first) assume (rst);
        if (!first) begin
            a_handshake : assert ({g_aw_ready, g_w_ready, g_v, g_bv, g_busy} ==
                                  {m_aw_ready, m_w_ready, m_v, m_bv, m_busy});
            a_request : assert (!g_v || ({g_laddr, g_qos, g_data, g_strb} ==
                                         {m_laddr, m_qos, m_data, m_strb}));
            a_response : assert (!g_bv || ({g_bid, g_bresp} == {m_bid, m_bresp}));
        end
    end

endmodule
