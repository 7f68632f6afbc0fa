// fl_apb_cdc: APB4 slave on the APB clock, register access port on the core clock.
// One access at a time: the APB access phase (PSEL and PENABLE high) launches a request word
// {write, addr, wdata, strb, prot} through fl_cdc_handshake into the core domain; the core
// answers one word {rdata, slverr} through a second fl_cdc_handshake; PREADY rises for one APB
// cycle when the answer is back. PREADY stays low in the access phase until then (wait states).
// Latency: about 4 APB cycles plus 4 core cycles per access.
// Core side: reg_valid/reg_ready request; the register file takes a request only while
// reg_rsp_ready (the answer crossing is idle) and pushes its answer with reg_rsp_valid in the
// cycle after; with one access open at a time the answer crossing is then always free.
module fl_apb_cdc (
    // APB clock domain
    input  wire        apb_pclk,
    input  wire        apb_rst,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [11:0] s_apb_paddr,
    input  wire [31:0] s_apb_pwdata,
    input  wire [3:0]  s_apb_pstrb,
    input  wire [2:0]  s_apb_pprot,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pready,
    output wire        s_apb_pslverr,
    // core clock domain
    input  wire        clk,
    input  wire        rst,
    output wire        reg_valid,
    input  wire        reg_ready,
    output wire        reg_write,
    output wire [11:0] reg_addr,
    output wire [31:0] reg_wdata,
    output wire [3:0]  reg_strb,
    output wire [2:0]  reg_prot,
    output wire        reg_rsp_ready,
    input  wire        reg_rsp_valid,
    input  wire [31:0] reg_rsp_rdata,
    input  wire        reg_rsp_slverr
);

    localparam integer REQ_W = 1 + 12 + 32 + 4 + 3;
    localparam integer RSP_W = 32 + 1;

    // APB side: one access open at a time.
    reg         busy_reg;
    reg         busy_next;
    reg         pready_reg;
    reg         pready_next;
    reg  [31:0] prdata_reg;
    reg         pslverr_reg;

    wire        req_src_ready;
    wire        req_launch;
    wire        rsp_dst_valid;
    wire [RSP_W-1:0] rsp_dst_data;
    wire [REQ_W-1:0] req_dst_data;

    // A new access is launched in its access phase, once, while no answer is pending and the
    // previous access has completed (PREADY returned low).
    assign req_launch = s_apb_psel && s_apb_penable && !busy_reg && !pready_reg && req_src_ready;

    always @* begin
        busy_next   = busy_reg;
        pready_next = 1'b0;
        if (req_launch) begin
            busy_next = 1'b1;
        end
        if (busy_reg && rsp_dst_valid) begin
            busy_next   = 1'b0;
            pready_next = 1'b1;
        end
    end

    always @(posedge apb_pclk) begin
        if (apb_rst) begin
            busy_reg   <= 1'b0;
            pready_reg <= 1'b0;
        end else begin
            busy_reg   <= busy_next;
            pready_reg <= pready_next;
        end
    end

    // Read data and error are datapath: loaded with the answer.
    always @(posedge apb_pclk) begin
        if (busy_reg && rsp_dst_valid) begin
            prdata_reg  <= rsp_dst_data[31:0];
            pslverr_reg <= rsp_dst_data[32];
        end
    end

    assign s_apb_pready  = pready_reg;
    assign s_apb_prdata  = pready_reg ? prdata_reg : 32'd0;
    assign s_apb_pslverr = pready_reg && pslverr_reg;

    fl_cdc_handshake #(
        .WIDTH(REQ_W)
    ) u_req_cdc (
        .src_clk   (apb_pclk),
        .src_rst   (apb_rst),
        .src_valid (req_launch),
        .src_ready (req_src_ready),
        .src_data  ({s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb, s_apb_pprot}),
        .dst_clk   (clk),
        .dst_rst   (rst),
        .dst_valid (reg_valid),
        .dst_ready (reg_ready),
        .dst_data  (req_dst_data)
    );

    // Request word: {pwrite, paddr[11:0], pwdata[31:0], pstrb[3:0], pprot[2:0]}.
    localparam integer PROT_LSB = 0;
    localparam integer STRB_LSB = PROT_LSB + 3;
    localparam integer WDATA_LSB = STRB_LSB + 4;
    localparam integer ADDR_LSB = WDATA_LSB + 32;

    assign reg_write = req_dst_data[REQ_W-1];
    assign reg_addr  = req_dst_data[ADDR_LSB +: 12];
    assign reg_wdata = req_dst_data[WDATA_LSB +: 32];
    assign reg_strb  = req_dst_data[STRB_LSB +: 4];
    assign reg_prot  = req_dst_data[PROT_LSB +: 3];

    fl_cdc_handshake #(
        .WIDTH(RSP_W)
    ) u_rsp_cdc (
        .src_clk   (clk),
        .src_rst   (rst),
        .src_valid (reg_rsp_valid),
        .src_ready (reg_rsp_ready),
        .src_data  ({reg_rsp_slverr, reg_rsp_rdata}),
        .dst_clk   (apb_pclk),
        .dst_rst   (apb_rst),
        .dst_valid (rsp_dst_valid),
        .dst_ready (busy_reg),
        .dst_data  (rsp_dst_data)
    );

endmodule
